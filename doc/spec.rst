Uyuni-DCE codec specification
=============================

This note defines the Uyuni-DCE bitstream and the coding process that
produces it. A decoder can be written from it alone. Where the encoder has a
free choice the bitstream does not constrain, the choice made by this
implementation is given in `Reference encoder decisions`_, so that a model
encoder can match the hardware bit for bit.

Numbers are integers. ``>>`` is an arithmetic right shift (floor division by a
power of two), ``<<`` a left shift, ``floor`` and ``ceil`` round towards minus
and plus infinity, ``clamp(x, lo, hi)`` is ``min(max(x, lo), hi)``. Bit strings
are written most significant bit first.

Picture, slices and groups
--------------------------

A picture is ``pic_width`` x ``pic_height`` pixels. It is cut into ``m`` slice
columns of ``slice_width`` pixels (``pic_width = m x slice_width``, m from 1 to
4) and into slice rows of ``slice_height`` lines. A slice is one slice column
of one slice row, and every slice is coded independently of every other slice.
We write ``L`` for ``slice_width``.

Each line of a slice is cut into ``G = ceil(L / 3)`` groups of 3 consecutive
pixels. Group ``k`` of a line (``k`` from 0) holds the pixels at positions
``3k``, ``3k + 1`` and ``3k + 2``. When ``L`` is not a multiple of 3, the last
group is padded by repeating its last real pixel. The padded pixels are coded
like real ones and dropped by the decoder. The groups of a slice are numbered
``n = l x G + k`` for line ``l`` of the slice, so a slice has
``Ns = G x slice_height`` groups.

A unit is the set of 3 samples of one component that a group codes. There are
three substreams. Substream 0 carries the luma units and all mode signalling,
substreams 1 and 2 carry the chroma units as given in `Formats`_.

Rate, chunks and slice size
---------------------------

The target rate ``bpp`` is programmed in sixteenths of a bit per pixel
(``bpp16`` from 96 to 192, 6 to 12 bits per pixel). Every line of every slice
produces a chunk of exactly::

    chunk_size = ceil(L x bpp16 / 128)   bytes
    B          = 8 x chunk_size          bits

so every slice is exactly ``SB = B x slice_height`` bits.

The constant rate is fixed per group. With ``rq = floor(B / G)`` and
``rr = B - rq x G``, group ``k`` of a line carries::

    r(k) = floor((k + 1) x B / G) - floor(k x B / G)

bits of rate, which is ``rq`` or ``rq + 1``. The sequence is produced with a
remainder accumulator that is cleared at the start of every line:
``a = a + rr``, and ``r = rq + 1`` with ``a = a - G`` when ``a >= G``, else
``r = rq``. For slice group ``n`` we write ``r(n)`` for the rate of its line
group, and ``R(n) = r(0) + ... + r(n)`` with ``R(n) = 0`` for ``n < 0``. Any
whole number of lines adds up to whole chunks: ``R(l x G - 1) = l x B``.

Formats
-------

The block accepts 8-, 10- or 12-bit samples (``bpc``). Input is RGB or YCbCr.
RGB is accepted in 4:4:4 only. YCbCr is accepted in 4:4:4, 4:2:2 and 4:2:0.

Colour transform
~~~~~~~~~~~~~~~~

RGB is converted to YCoCg-R before coding and back after decoding::

    Co = R - B
    t  = B + (Co >> 1)
    Cg = G - t
    Y  = t + (Cg >> 1)

Co and Cg are stored with an offset of ``2^bpc`` so every coded sample is
non-negative: component 0 is Y, component 1 is ``Co + 2^bpc``, component 2 is
``Cg + 2^bpc``. The inverse is::

    Co = c1 - 2^bpc
    Cg = c2 - 2^bpc
    t  = Y - (Cg >> 1)
    G  = Cg + t
    B  = t - (Co >> 1)
    R  = B + Co

and the decoder clamps R, G and B to ``[0, 2^bpc - 1]``. YCbCr is coded as it
arrives, component 0 Y, 1 Cb, 2 Cr.

The coded bit depth of component ``c`` is ``cbd(c)``: ``bpc`` for Y, Cb and
Cr, ``bpc + 1`` for Co and Cg. Samples lie in ``[0, 2^cbd(c) - 1]``.

Chroma subsampling
~~~~~~~~~~~~~~~~~~

In 4:2:2 each line carries ``L / 2`` Cb and ``L / 2`` Cr samples, one per pair
of pixels. In 4:2:0 even lines of the picture carry Cb and odd lines Cr, again
``L / 2`` per slice line. When a 4:2:0 picture has an odd line count, its last
line carries both. A chroma unit is 3 consecutive chroma samples of one
component, so chroma unit ``u`` of a line holds chroma samples ``3u`` to
``3u + 2`` and spans pixels ``6u`` to ``6u + 5``. A line has
``Gc = ceil(L / 6)`` chroma units of each component it carries, and the last
one is padded by repeating its last real sample.

Chroma units are placed in groups as follows. Cb unit ``u`` is coded in group
``2u`` and Cr unit ``u`` in group ``min(2u + 1, G - 1)``, on every line that
carries that component. A group therefore codes its luma unit and at most one
chroma unit, except the last group of a line when ``G`` is odd and the line
carries both components.

Substream use:

=========  ===========  =====================================  ================
Format     Substream 0  Substream 1                            Substream 2
=========  ===========  =====================================  ================
4:4:4      Y            Co or Cb, every group                  Cg or Cr, every
                                                               group
4:2:2      Y            Cb units                               Cr units
4:2:0      Y            the chroma units of the line (Cb then  unused
                        Cr in a group that codes both)
=========  ===========  =====================================  ================

A substream that carries units in the format is active. The number of active
substreams is ``A`` (3, 3 and 2). 4:2:0 carries all chroma in substream 1
because substream 2 would otherwise go without bits for a whole line, which the
mux delay could not absorb.

Index colour history and block prediction are 4:4:4 tools. In 4:2:2 and 4:2:0
every group is coded in P-mode with MAP or in midpoint mode.

Quantization
------------

The quantization parameter ``QP`` runs from 0 to ``QPmax = 2 x (bpc - 1)``.
Each component has a power-of-two step ``2^s(c)``::

    s(0) = floor(QP / 2)
    s(c) = ceil(QP / 2) + cbd(c) - bpc     for c = 1, 2

so the midpoint width ``mw(c) = cbd(c) - s(c)`` is ``bpc - floor(QP / 2)`` for
luma and ``bpc - ceil(QP / 2)`` for chroma, and is 1 at ``QPmax``. The error
bound of component ``c`` is ``eb(c) = 0`` when ``s(c) = 0`` and
``2^(s(c) - 1)`` otherwise.

A residual ``e`` is quantized and dequantized as::

    h = (s > 0) ? 2^(s - 1) : 0
    q = (e + h) >> s
    e' = q << s

so ``-h <= e - e' < h`` when ``s > 0`` and ``e' = e`` when ``s = 0``.

Every reconstructed sample, in every mode, differs from its source by at most
``eb(c)``. For RGB input the bound carries over to the RGB samples that the
decoder outputs as::

    et = eb(0) + ceil(eb(2) / 2)
    eG = eb(2) + et
    eB = et + ceil(eb(1) / 2)
    eR = eB + eb(1)

Clamping to the sample range only reduces an error.

Prediction and reconstruction
-----------------------------

We write ``x(j, c)`` for the source sample of component ``c`` of pixel ``j``
(0 to 2) of the group, which starts at line position ``i = 3k``. ``rec`` is the
reconstruction of the current line and ``above(p, c)`` the reconstruction of
the line above at position ``clamp(p, 0, L - 1)``. The line above is the
previous line of the same slice. On the first line of a slice there is none.
For subsampled chroma the positions are chroma sample positions, clamped to
``[0, L / 2 - 1]``, and the line above of a chroma component is the nearest
earlier line of the slice that carried that component. A line with no such
earlier line is treated as a first line for that component.

The left neighbour ``a(c)`` of a group is the same for all three pixels:

* inside a line, the reconstruction of the last pixel of the previous group
  (for a chroma unit, the last sample of the previous unit of the component);
* at the first group of a line (for a chroma unit, its first unit in the
  line), ``above(0, c)``;
* at the first group of a first line, the midpoint ``2^(cbd(c) - 1)``.

The first group of a line therefore takes nothing from the previous group, and
the last group of one line and the first of the next can be coded back to back.

P-mode with MAP
~~~~~~~~~~~~~~~

For pixel ``j`` with ``b = above(i + j, c)`` and ``cc = above(i + j - 1, c)``
the median-adaptive predictor is::

    P(j, c) = clamp(a + b - cc, min(a, b), max(a, b))

On a first line ``P(j, c) = a``. The residual is ``e = x - P``. Note that
``x - P`` is one of ``x - a``, ``x - b`` or ``(x - b + cc) - a``, chosen by
comparing ``a`` with ``b`` and ``cc``, so only the subtraction of ``a`` and the
select depend on the previous group.

P-mode with block prediction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Block prediction (BP) uses a vector ``v`` from 3 to 32 and predicts
``P(j, c) = rec(i + j - v, c)``, the reconstruction of the same line ``v``
pixels to the left. Every reference lies in the previous 32 reconstructed
pixels and outside the current group. A vector is allowed only when
``i - v >= 0``. A stream with a vector that reaches before the start of its
line (``i - v < 0``) is invalid, and a decoder reports an error for the slice
that names the group and outputs no picture for the frame. BP exists in 4:4:4
only and only when enabled in the header.

A group can be coded with BP only when its QP is at least ``QPbp = 6``, at
every depth. Every BP unit is coded against a predicted size of 0 (see `Size
prediction`_), so a BP luma unit of width ``w`` takes at most
``1 + 10 + (w + 2) + 3w = 4w + 13`` bits (flag, mode field with the vector,
prefix and residuals). With ``w`` at most ``mw(0) = bpc - floor(QP / 2)`` this
is at most ``4 x bpc + 1`` from ``QP = 6`` on and ``4 x bpc + 5`` at ``QP = 4``
and 5. From ``QPbp`` on a BP luma unit therefore fits the P-mode term of
``maxSe`` (see `Substream multiplexing`_), and BP adds no term of its own. A
BP chroma unit takes at most ``4w + 1`` bits, as a P-mode chroma unit after a
predicted size of 0 does. A decoder rejects a BP group below ``QPbp``.

Quantization and reconstruction in P-mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each residual is quantized with the group's ``s(c)`` to ``q(j, c)`` and
reconstructed as::

    rec(j, c) = clamp(P(j, c) + (q(j, c) << s(c)), 0, 2^cbd(c) - 1)

The size of a quantized residual is ``rs(q) = 0`` for ``q = 0``, else the
smallest ``w`` with ``-2^(w-1) <= q <= 2^(w-1) - 1``. The required size of a
unit is ``rsize = max over j of rs(q(j, c))``. P-mode is allowed for a group
only when ``rsize <= mw(c)`` for every unit it codes.

Midpoint mode
~~~~~~~~~~~~~

Each sample is coded as its ``mw(c)`` most significant bits,
``q = x >> s(c)``, and reconstructed at the middle of its step::

    rec = (q << s(c)) + ((s(c) > 0) ? 2^(s(c) - 1) : 0)

The midpoint reconstruction depends on the source and ``QP`` only.

Index colour history (ICH) mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each slice keeps a history of 32 entries, each a valid bit and a colour of
three coded-space samples. All entries are invalid at the start of a slice.
After every group ``n``, in any mode, the history is updated with the
reconstructed real pixels of the group, pixel 0 first: when the colour equals a
valid entry at index ``e``, that entry moves to index 0 and entries 0 to
``e - 1`` move down by one; otherwise the colour is inserted at index 0, every
entry moves down by one and entry 31 is dropped. ``H(n)`` is the history after
the update of group ``n``, and ``H(n)`` for ``n < 0`` is empty.

Group ``n`` indexes ``H(n - 4)``. On the first line of a slice, indices 0 to 31
select history entries. Off the first line, indices 0 to 24 select history
entries and index ``25 + d`` (``d`` from 0 to 6) selects ``above(i - 2 + d)``.
Each pixel of an ICH group is reconstructed as the colour its index selects. An
index must select a valid entry. ICH exists in 4:4:4 only and only when enabled
in the header.

Size prediction
~~~~~~~~~~~~~~~

Each component keeps a predicted size ``ps(c)``. It is 0 at the start of every
line. After a P-mode unit it becomes that unit's ``rsize``, after a midpoint
unit ``mw(c)`` of that group, and an ICH group leaves it unchanged. A unit of
a MAP group uses ``pse = min(ps(c), mw(c))`` with the current group's ``mw``.
A unit of a BP group uses ``pse = 0``, and ``ps(c)`` becomes its ``rsize`` as
for MAP.

A BP group often follows a midpoint group, and with ``pse = mw`` its units
would be coded in the full midpoint width, which together with the mode field
makes BP larger than midpoint mode even when it predicts exactly. With
``pse = 0`` an exact BP group costs its mode field, three one-bit prefixes and
the padding.

Group syntax
------------

Every group starts in substream 0 with a one-bit flatness flag, followed by a
mode field that is merged with the luma size prefix:

=========================  ===================================================
Substream 0 after the      Meaning
flatness flag
=========================  ===================================================
``0``                      P-mode with MAP, luma prefix value 0
``11`` then ``(p - 1)``    P-mode with MAP, luma prefix value ``p >= 1``
ones and a ``0``
``10 0``                   midpoint mode
``10 10``                  ICH mode
``10 110`` then 5 bits     P-mode with BP, vector ``3 + value`` (value 0 to 29)
``10 111``                 P-mode with BP, vector of the last group of the
                           same line coded in BP mode
=========================  ===================================================

A BP group then carries its luma prefix as a P-mode group does (``0`` or ``11``
and unary), where ``10`` is not allowed. ``10 111`` is not allowed when no
earlier group of the line was coded in BP mode. BP vector values 30 and 31 are
reserved.

P-mode unit
~~~~~~~~~~~

A P-mode unit is coded in width ``w = max(rsize, pse)``. The prefix value is
``p = w - pse``. The luma prefix is coded as above, a chroma prefix as ``p``
ones and a ``0``. The prefix is followed by the three residuals ``q(0)``,
``q(1)``, ``q(2)`` in ``w``-bit two's complement (nothing when ``w = 0``).

Midpoint unit
~~~~~~~~~~~~~

Three samples of ``mw(c)`` bits each, unsigned.

ICH group
~~~~~~~~~

The index of pixel ``j`` is coded in 5 bits in substream ``j``: pixel 0 in
substream 0 after the mode field, pixels 1 and 2 alone in substreams 1 and 2.

Unit length, padding and stuffing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bits a group puts into one substream are padded with zeros at their end to
a minimum length, so the decoder's funnel of every active substream drains at a
known minimum rate:

* ``Lmin = 5`` bits for substream 0 and for every 4:4:4 chroma unit;
* 10 bits for each subsampled chroma unit (a group that codes two chroma units
  in substream 1 pads each of them to 10).

A substream without a unit in the group gets no bits. The size of a group
``S(n)`` is the total over its substreams after padding.

When the rate controller requires stuffing (see `Rate control`_), ``stuff(n)``
zero bits are appended to the group's substream 0 bits after their padding.
The decoder knows ``stuff(n)`` and skips it.

Order inside a group: substream 0 holds the flatness flag, the mode field (with
the BP vector of a BP group), the luma prefix, the luma residuals or samples,
the padding and the stuffing. Each chroma substream holds its unit (prefix and
residuals, or samples, or ICH index) and padding. In 4:2:0 a group that codes
two chroma units puts the Cb unit first.

Rate control
------------

Rate control is part of the decoding process. The decoder repeats it from the
group sizes, so no QP is sent. Its state is kept per slice and restarts at the
first group of every slice.

Derived constants (see `Derived values`_): the removal delay ``K`` in groups,
the slice-start credit ``J`` in groups, the buffer size ``BS = K x rq``, the
absolute thresholds ``T(0..14)`` and the mux reserve ``X``.

Let ``C(n)`` be the number of bits of groups 0 to ``n`` of the slice,
stuffing included (``C(n) = 0`` for ``n < 0``). ``Smax(q, n)`` is the size of
group ``n`` in midpoint mode at QP ``q``, padding included, which is the
largest size group ``n`` can take at that QP. The cap is::

    cap(n) = min(R(n) + J x rq, E(n))

The credit ``J x rq`` lets the first groups of a slice spend up to ``J``
groups' rate ahead of their own. Without it group 0 may spend only ``r(0)``
bits while the guard must fit three midpoint groups, so every slice would
start near ``QPmax`` and carry most of its error in its first groups.

With one slice column, ``E(n) = SB - X - Z(n)``, where ``Z(n)`` is the sum of
``Smax(QPmax, j)`` over the groups ``j`` after ``n`` in the slice. With two or
more columns, ``E(n) = (l + 1) x B - X - Z(n)`` for group ``n`` in line ``l``,
where ``Z(n)`` is the sum over the groups after ``n`` in the same line. The
line form keeps every bit of a line inside the line's own chunk, even counting
the mux words requested ahead, so no bit has to wait for the other columns'
chunks of the next picture line.

Fullness::

    F(n) = C(n) - R(n - K)

The rate controller keeps three guarantees for every content and every
accepted configuration:

* Latency and overflow: ``C(n) <= R(n) + J x rq <= R(n + J)``, so every bit
  of group ``n`` is due within ``Xs + J`` slots plus the drain delay after
  the group (see `Latency`_).
* Exact slice size: ``C(Ns - 1) <= SB - X``, so the slice's mux words and their
  padding fit in ``SB`` bits. With two or more columns, also
  ``C(n) <= (l + 1) x B - X`` at the last group ``n`` of every line ``l``.
* No underflow: ``C(n) >= R(n - K)``, so the drain finds its bits present.

The credit leaves the other two guarantees as they were. The credit shrinks
``K`` by ``J`` groups, so ``R(n - K)`` grows, but ``R(n - K) <= cap(n)``
still follows from ``r(j) >= rq >= Smax(QPmax, j)`` and ``K x rq >= X``, and
``J`` is taken only from the slack above the smallest ``K`` that keeps
``K x rq >= X``. Stuffing is unchanged, so ``C(n) >= R(n - K)`` holds.
Because ``K = Drb - M - 1``, slot ``t`` still makes due only
``R(t - Drb) <= C(t - M - 1)``. ``E(n)``, ``maxSe``, ``X`` and ``M`` do not
depend on ``J``, so the exact slice size, the line chunks and the mux delay
are unaffected.

QP of group n
~~~~~~~~~~~~~

The QP of group ``n`` uses the state after group ``n - 3``. The lag is 3 groups
for every group, the first groups of a line included, so it holds when the
short last group of a line is followed at once by the next line.

1. Table: ``idx`` is the number of thresholds ``T(i)`` with
   ``F(n - 3) >= T(i)``, and ``q1 = min(qp_table[idx], QPmax)``.
2. First line: on line 0 of the slice, ``q2 = clamp(q1 + first_line_offset, 0,
   QPmax)``, else ``q2 = q1``.
3. Flatness: when the group's flatness flag is 1, ``q3 = min(q2, flat_qp)``,
   else ``q3 = q2``.
4. Guard: the projection starts at ``Y = C(n - 3)`` and, for ``j = n - 2`` and
   ``j = n - 1`` in that order when ``j >= 0``, sets
   ``Y = max(Y + Smax(QP(j), j), R(j - K))``. ``QP(n)`` is the smallest
   ``q >= q3`` with ``Y + Smax(q, n) <= cap(n)``, and ``QPmax`` when there is
   none.

For ``n < 0`` we take ``C(n) = 0`` and ``F(n) = 0``. The first groups of a
slice therefore start from the table's lowest entries, and the guard holds them
to the rate, which it relaxes as the groups come in under their bound.

Stuffing
~~~~~~~~

After group ``n`` is coded with size ``S(n)``::

    stuff(n) = max(0, R(n - K) - C(n - 1) - S(n))
    C(n)     = C(n - 1) + S(n) + stuff(n)

Why the guarantees hold
~~~~~~~~~~~~~~~~~~~~~~~

Validation ensures ``Smax(QPmax, n) <= rq <= r(n)`` for every group,
``Ns x Smin <= SB - X`` (one column) or ``G x Smin <= B - X`` (two or more
columns), and ``K x rq >= X``. Then ``cap`` grows by at least
``Smax(QPmax, n)`` from group to group, ``R(n - K) <= cap(n)`` for every
``n``, and the guard always finds
``QPmax`` acceptable when the previous guard steps held. Stuffing never makes
``C(n)`` exceed ``max(C(n - 1) + S(n), R(n - K))``, which is what the
projection assumes. The bits of substream 0 in a stuffed group never exceed
``r(n - K)``.

Substream multiplexing
----------------------

The three substreams of a slice are merged into one stream of mux words of
``W = 16`` bits. The order is the order in which a decoder with one funnel
shifter per substream requests them, so the decoder never has to look ahead.

Maximum unit size ``maxSe``, the same for every substream, is the largest of:

* ``4 x bpc + 3`` (a P-mode luma unit with mode field and flag);
* ``4 x bpc + 1`` (a chroma unit), or ``8 x bpc + 2`` in 4:2:0;
* ``ceil(B / G)`` (substream 0 bits of a stuffed group).

Request rule, with ``f(k)`` the number of bits in the funnel of active
substream ``k``, all 0 at the start of the slice:

1. Before group 0, for each active substream in order 0, 1, 2: while
   ``f(k) < maxSe``, take the next mux word for substream ``k`` and add ``W``
   to ``f(k)``.
2. Group ``n`` is decoded and its bits are removed from the funnels.
3. If ``n < Ns - 1``, repeat step 1 and go on with group ``n + 1``.

Each mux word taken for substream ``k`` holds the next ``W`` bits of that
substream, earliest bit in the most significant position. Bits beyond the last
bit the slice puts into the substream are zero. After the last mux word, the
slice stream is filled with zero bits up to exactly ``SB`` bits. The rate
controller ensures there is room: at most ``W + maxSe - 1`` bits of each active
substream are left unused, which is the reserve ``X = A x (W + maxSe - 1)``.

Mux delay
~~~~~~~~~

The encoder runs the same request rule, ``M`` groups behind its own coding:
the requests that follow group ``j`` are made when group ``j + M`` has been
coded, and the remaining requests of a slice as soon as its last group has been
coded. With ``M = ceil((W + maxSe - 1) / 5) + 3``, every requested word is
complete when it is requested, because every active substream receives at least
5 bits per group on average over any ``M`` groups. ``M`` fixes the encoder's
timing only. The bitstream does not depend on it.

Slice stream and drain
----------------------

The slice stream is the ``SB`` bits of mux words and fill. Byte ``b`` of it
holds stream bits ``8b`` to ``8b + 7``, the earliest bit in bit 7. Chunk ``l``
of the slice is bytes ``l x chunk_size`` to ``(l + 1) x chunk_size - 1``.

The stream leaves the encoder on a schedule of slots. A slot is one group of
the slice column, or 3 idle cycles while a finished slice still owes bits. The
slots of slice ``s`` count from its first group: the first ``Drb`` slots are
its own groups, so idle time before a slice starts or between its lines never
counts towards its initial delay. Slot ``t`` of slice ``s`` (``t >= Drb``)
makes due the bits up to ``R(t - Drb)``, where ``R(n) = SB`` for
``n >= Ns``. After the slice's
last group its slots are the groups of the next slice in the column and idle
slots. ``Drb = K + M + 1``, so the bits made due at slot ``t`` were requested
at or before the request step ``t - M - 1`` and are present.

An idle slot is counted on every third consecutive cycle in which the core
starts no group while a finished slice still owes bits, and a group restarts
that count. The slices of a column form one byte stream, so a slice's bytes
follow those of the slice before it even when they are due earlier, as can
happen after a frame whose set has a larger ``Drb``.

A byte is due when all its bits are due. The encoder sends a byte once it is
due, present and its turn has come in the output order.

Output framing
--------------

The output of a frame is one header packet, then one packet per picture line.
The packet of picture line ``y`` holds chunk ``y mod slice_height`` of the
slices of slice row ``y / slice_height``, for column 0, then column 1, up to
column ``m - 1``, so it is ``m x chunk_size`` bytes long. Bytes are packed
contiguously into 8-byte beats, the first byte in ``tdata[7:0]``. Every beat of
a packet is full except its last, whose ``tkeep`` has the low ``N`` bits set
for ``N`` valid bytes. ``tuser[0]`` is set on the first beat of the header
packet only.

Header packet
~~~~~~~~~~~~~

64 bytes, multi-byte fields little-endian:

=====  ======  ==================================================================
Byte   Size    Field
=====  ======  ==================================================================
0      4       magic ``0x55 0x44 0x43 0x45``
4      1       version, 1
5      1       bits 1:0 chroma format (0 4:4:4, 1 4:2:2, 2 4:2:0), bit 2 YCbCr
               (0 RGB), bit 3 ICH enabled, bit 4 BP enabled, bits 7:5 zero
6      1       ``bpc``
7      1       ``m``
8      2       ``pic_width``
10     2       ``pic_height``
12     2       ``slice_width``
14     1       ``slice_height``
15     1       ``bpp16``
16     2       ``chunk_size``
18     2       ``Drb``
20     2       ``K``
22     1       ``M``
23     1       ``flat_qp``
24     1       ``first_line_offset`` (two's complement)
25     1       ``flat_threshold``
26     1       ``J``
27     1       zero
28     16      ``qp_table[0..15]``
44     15      threshold fractions ``th(0..14)``
59     5       zero
=====  ======  ==================================================================

The decoder takes every other value from `Derived values`_. ``J`` is carried
because it depends on ``gap``, which the decoder does not know, and a decoder
checks it as it checks ``Drb``. A decoder rejects a header whose magic,
version or derived values disagree with its own derivation.

Derived values
--------------

Every value below is computed by the block from the committed configuration,
and validation uses them.

==============  ===================================================================
Value           Rule
==============  ===================================================================
``m``           ``pic_width / slice_width``
``G``           ``ceil(L / 3)``
``chunk_size``  ``ceil(L x bpp16 / 128)``
``rq``, ``rr``  ``floor(B / G)``, ``B - rq x G``
``Ns``          ``G x slice_height``
``SB``          ``B x slice_height``
``QPmax``       ``2 x (bpc - 1)``
``A``           active substreams: 3, or 2 in 4:2:0
``maxSe``       see `Substream multiplexing`_
``X``           ``A x (W + maxSe - 1)``
``M``           ``ceil((W + maxSe - 1) / 5) + 3``
``Xs``          ``ceil(X / rq)``
``Smin``        largest ``Smax(QPmax, n)`` over the groups of the picture, must
                not exceed ``rq``
``dlim``        deal admission limit, ``ceil((m - 1) x L / m) + 8`` pixels
``Dmax``        ``2 x L + 128`` cycles
``Drb0``        the largest value of ``Drb`` for which ``D <= Dmax`` with ``J = 0``
``J``           ``min(4, max(0, Drb0 - M - 1 - max(1, Xs)))``
``Drb``         ``Drb0 - J``
``K``           ``Drb - M - 1``
``BS``          ``K x rq``
``T(i)``        ``(th(i) x BS) >> 8`` for ``i`` from 0 to 14
``D``           ``dlim + Cpipe + 3 x (Drb + Xs + J) + gap x (floor((Drb + Xs + J) / G) + 2)``
``lag``         ``Rphys - (ceil(B / G) x (Drb + Xs + J + 1) + X + Bint + 64)`` bits
==============  ===================================================================

``gap`` is the programmed largest number of idle input cycles of one line,
counting those after the previous line of the same frame and those between the
line's own beats.
``Cpipe = 56`` cycles bounds the pipeline delay of this implementation from
deal buffer to output port. ``Rphys = 32,768`` bits is the physical rate buffer
of a slice core. ``Bint = 8 x ceil((m - 1) x chunk_size / m)`` is the
interleave backlog a column can build while earlier columns of the same line
are sent.

``Smin`` is 17 bits at every depth. It is 27 bits when a group of the picture
codes two chroma units, which happens in 4:2:2 with an odd ``G`` and in 4:2:0
with an odd ``G`` and an odd ``pic_height``.

The credit is taken only from the slack of ``K`` above ``max(1, Xs)``, so a
configuration that is valid with ``J = 0`` stays valid. Since
``Drb + J = Drb0``, ``D`` and ``lag`` keep their ``J = 0`` values, while
``K`` and ``BS`` shrink by ``J`` groups and the thresholds with ``BS``.

Latency
~~~~~~~

A bit of group ``n`` lies at a stream position of at most ``C(n - 1) + X``,
which is due at most ``Xs + J`` slots after the group's own rate. Its pixels
wait at most ``dlim`` cycles in the deal buffer, during which later columns
also wait for earlier columns' chunks, and at most ``Cpipe`` cycles in the
pipeline. The drain is paced by groups, so every idle input cycle inside the
drain window adds one cycle, whether it falls between lines or inside a line.
A stall that leaves a slice core without pixels in the middle of a slice adds
its length in the same way. With two or more columns every bit of a line lies
in its own line's chunk, so the wait in the deal buffer and the wait for the
earlier columns' chunks overlap and together stay within ``dlim``. So, while
the idle cycles of every input line stay within ``gap``, the last bit of every
group leaves the block no later than ``D`` cycles after the group's first
pixel arrived, for any content, and with a ready link the cycle of every output
beat depends on the configuration and the input timing only.

A frame's bytes follow the previous frame's last packet. When a frame's set
has a smaller ``D`` than the set of the previous coded frame, its start of
frame is accepted no earlier than ``D_prev - D`` cycles after the last input or
padding beat of the previous coded frame, so that frame's tail cannot push the
new frame past its own bound. A dropped frame neither waits for this hold nor
restarts it.

Validation
----------

Validation checks the committed configuration in this order and reports the
first failure as the status code:

====  =====================================================================
Code  Failure
====  =====================================================================
0     none: the configuration is valid
1     ``slice_width`` is not a multiple of 4 or outside 16 to 1,024
2     ``pic_width`` is not 1, 2, 3 or 4 times ``slice_width``
3     ``slice_height`` outside 8 to 64
4     ``pic_height`` is zero or not a multiple of ``slice_height``
5     ``bpc`` is not 8, 10 or 12
6     reserved chroma format, RGB with 4:2:2 or 4:2:0, or ``ICH_EN`` or
      ``BP_EN`` with 4:2:2 or 4:2:0
7     ``bpp16`` outside 96 to 192
8     ``Smin > rq``, or ``Ns x Smin > SB - X`` with one column, or
      ``G x Smin > B - X`` with two or more: groups at ``QPmax`` do not fit
      the per-group rate, the slice or the line
9     ``Drb`` gives ``K < 1``, ``K x rq < X`` or ``Drb >= Ns``, or no
      value gives ``D <= Dmax``
10    reserved, never raised
11    reserved, never raised
====  =====================================================================

Code 8 sets the narrowest slice. With two or more columns every line must
hold its groups at ``QPmax`` and the reserve, ``G x Smin <= B - X``. Near
6 bpp a group's rate is only one bit above ``Smin`` (18 and 17 bits in 4:4:4),
so a line needs about ``X`` groups before the reserve fits. Neither term can
shrink without giving up a guarantee. ``X`` is the most the request rule takes
ahead of the coded bits, and a line that does not keep it free can push its
own last bits into the next chunk of its column, which leaves only after the
other columns' chunks of the next picture line. ``Smin`` follows from
``QPmax`` and the minimum unit lengths, on which the mux delay ``M`` rests.

The smallest slice width that passes code 8 with two or more columns, for
4:4:4 at 10 bpc with or without BP (``Smin = 17``, ``maxSe = 43``,
``X = 174``), is the same for 2, 3 and 4 columns:

=====  ======  ========================================================
bpp    Width   Note
=====  ======  ========================================================
6      528     532, 536 and 544 fail again, every width from 548 passes
8      80
10     44
12     32
=====  ======  ========================================================

The gaps at 6 bpp come from a short last group, which costs a whole ``Smin``
but brings less than a whole group's share of ``B``. Widths that are
multiples of 12 have no short group and pass from 528 on. With one column the
reserve is spread over the whole slice. At 6 bpp the narrowest slice of height
8 that passes is 72 pixels wide, 76, 80 and 88 fail, and every width from 92
passes.

Code 10 is not raised because no configuration that passes code 9 can reach
``lag < 0``. ``lag`` falls as ``Drb + J`` grows, ``Drb + J`` is largest at
``gap = 0``, and ``lag`` does not depend on ``slice_height``. At
``gap = 0``, over every legal ``slice_width``, column count, ``bpc``, format,
``bpp16`` and ``BP_EN``, with slice heights 8, 63 and 64, the smallest
``lag`` of a configuration that passes codes 1 to 9 is 7,098 bits (one
column of width 1,024, 4:2:0 at 12 bpc, ``bpp16 = 188``, among others), and
7,126 bits with BP enabled (one column of width 1,024, 4:4:4 at 12 bpc,
``bpp16 = 188``). The block still derives ``lag`` for the rate buffer
schedule.

Reference encoder decisions
---------------------------

This implementation decides as follows. A model encoder that decides the same
way produces the same bits.

Flatness flag
~~~~~~~~~~~~~

The flag is 1 when, for every component the group codes, the largest and the
smallest coded-space source sample over the group's real pixels (real samples
of a chroma unit) differ by at most ``flat_threshold << (cbd(c) - 8)``.

Mode
~~~~

With ``SP`` the size of the group in P-mode (BP when BP is chosen below and
the group's QP is at least ``QPbp``, else MAP), ``SM`` its size in midpoint
mode and ``SI`` its size in ICH mode:

1. The candidate is P-mode when P-mode is allowed and ``SP <= SM``, else
   midpoint mode.
2. ICH mode replaces the candidate when ICH is enabled, every pixel has an
   index whose colour is within ``eb(c)`` of the source on every component, and
   ``SI`` is smaller than the candidate's size.

The ICH index of a pixel is the lowest index whose colour is within bound. A
padded pixel uses the index of the last real pixel.

Block prediction
~~~~~~~~~~~~~~~~

BP is considered for group ``n`` when BP is enabled and ``k >= 2`` within the
line. The decision is taken on group ``n - 2`` of the same line, at position
``i2 = i - 6``, from coded-space source samples of the line and the
reconstructed line above. It estimates the bits that group ``n - 2`` would
take with BP and with MAP at the QP of group ``n - 2``, and group ``n`` can
use BP only when BP wins on group ``n - 2``. Group ``n - 2`` is never the last
group of its line, so its three pixels are real.

Vector costs. A vector ``v`` from 3 to 32 is allowed when ``i2 - v >= 0``.
For every allowed vector, pixel ``j`` (0 to 2) and component ``c``::

    d(v, j, c) = |x(i2 + j, c) - x(i2 + j - v, c)|
    SAD(v)     = sum over j and c of d(v, j, c)
    D(v, c)    = max over j of d(v, j, c)

The best vector ``vb`` is the allowed vector with the smallest ``SAD(v)``, the
smallest vector on equal SAD, and ``Dbp(c) = D(vb, c)``. The SAD only picks
the vector. A group ``n - 2`` without an allowed vector (``k = 2``) does not
win, and its MAP cost is not needed.

MAP cost. ``Dmap(c)`` is the largest over ``j`` of ``|x(i2 + j, c) - P(j, c)|``
with ``P`` the MAP predictor whose left neighbour is the source pixel
``x(i2 - 1, c)`` for all three pixels and whose ``b`` and ``cc`` come from the
reconstructed line above. On a first line ``P`` is that left neighbour.

Bit estimate. With ``s(c)`` the step of component ``c`` at ``QP(n - 2)`` (see
`Quantization`_) and ``h(c) = 2^(s(c) - 1)``, or 0 when ``s(c) = 0``, the
estimated residual size of a largest difference ``D`` is::

    u(D, c) = (D + h(c)) >> s(c)
    z(D, c) = 0                          when u(D, c) = 0
            = floor(log2(u(D, c))) + 2   otherwise

which is ``rs`` of ``u`` taken as a positive quantized residual. With
``z(c) = z(Dmap(c), c)`` the MAP estimate is::

    Emap = max(5, 2 + 3 z(0)) + max(5, 1 + 3 z(1)) + max(5, 1 + 3 z(2))

It counts three residuals and a one-bit prefix per unit, the flatness flag in
substream 0, and the 5-bit minimum unit length. The luma prefix bit of MAP is
also its mode bit. A BP unit is coded against a predicted size of 0, so its
prefix grows with its width. With ``z(c) = z(D(c), c)`` and ``m`` mode bits in
substream 0 the BP estimate is::

    E(D, m) = max(5, m + 4 z(0) + (z(0) > 0 ? 1 : 0))
              + max(5, 1 + 4 z(1)) + max(5, 1 + 4 z(2))

Equivalently, ``z(D, c) = 0`` when
``D + h(c) < 2^s(c)``, else the position of the leading one of ``D + h(c)``
minus ``s(c)`` plus 2, so no shifter is needed.

Win. Group ``n - 2`` continues a run when the decision gave BP to group
``n - 1`` and ``vb`` equals the vector of group ``n - 1``. Group ``n - 2``
with an allowed vector wins when::

    E(Dbp, 7)  <= Emap + 2     if it continues a run
    E(Dbp, 12) <= Emap         otherwise

12 mode bits are the flag, the five-bit BP code, the five-bit vector and a
one-bit prefix, and 7 are the flag, the repeat code and a one-bit prefix. A
new vector must pay for its vector against MAP. The 7 bits assume the repeat
code, although a running group after a group chosen below ``QPbp`` with
another vector codes ``10 110`` and its vector. A running vector may lose up
to 2 bits to MAP, because an exact vector takes a 7-bit luma unit where MAP's
quantized residuals of 0 take the 5-bit minimum, and without the margin such
a run ends wherever the QP is high. We chose the mode bits, the margin and
the ties from model runs on the ``periodic`` frame and the RGB frames of
``corpus_8bpp`` at 8 and 10 bits, 7 to 12 bpp, so those frames are no
independent check of them.

Use. The decision keeps one bit ``on`` per line, clear at the start of the
line. Group ``n`` uses BP, with vector ``vb`` of group ``n - 2``, when group
``n - 2`` wins and either ``on`` is set or group ``n - 3`` also won with the
same best vector. ``on`` then takes the decision of group ``n``, so BP is
entered after two wins in a row with one vector and left at the first group
``n - 2`` that does not win. Without the entry rule the best of up to 30
vectors beats MAP on noise and on smooth gradients by chance, and at 12 bits
such groups lost up to 3 dB in model runs. The win, ``vb`` and ``on`` are kept
for the next decision whether or not group ``n`` is then coded in BP mode.
Group ``n`` is coded with BP only when its own QP, the QP the rate controller
gives group ``n``, is at least ``QPbp``. Below ``QPbp`` the group is coded
exactly as when BP is not chosen, with MAP as its P-mode. The decision does
not depend on the QP of group ``n``.

A group coded in BP mode codes ``10 111`` when its vector equals the vector of
the last group of the line coded in BP mode, else ``10 110`` and the vector.

Cases at the edges of a line:

* ``k = 2``: group ``n - 2`` is the first group of the line, has no allowed
  vector and does not win, so ``on`` is clear after it. ``k = 3`` allows
  ``v = 3`` only and never continues a run. The earliest group that can use
  BP is ``k = 4``, after wins on groups 1 and 2 with ``v = 3``.
* A line start inside the window allows only the vectors with
  ``i2 - v >= 0``, and then ``i - v >= 0`` holds for group ``n``.
* On the first line of a slice BP is considered as on any other line, and
  MAP's cost uses ``P = x(i2 - 1, c)``.
* When ``vb`` of group ``n - 2`` differs from the vector of group ``n - 1``,
  group ``n - 2`` does not continue a run and needs ``E(Dbp, 12) <= Emap``.
  If it wins while ``on`` is set, group ``n`` predicts with the new vector at
  once, while group ``n - 1`` used the old one, and group ``n`` codes
  ``10 110`` and its vector unless the vector equals that of the last group of
  the line coded in BP mode.
* A group chosen for BP below ``QPbp`` is coded with MAP, and the next
  decision still counts it as using BP, so a run continues across it.
* The last group of a line, when short, uses BP as any other group ``n``, and
  its padded pixels are predicted like real ones.

Quantities and widths, at ``cbd`` up to 13 bits:

==============  ======  ==============================================
Quantity        Bits    Range
==============  ======  ==============================================
``d``, ``D``    13      0 to ``2^cbd(c) - 1``
``D + h``       14      0 to ``2^13 - 1 + 2^11``
``SAD``         16      0 to ``3 x (2^12 - 1) + 6 x (2^13 - 1)``
``z``           4       0 to 14
``E``           8       15 to 183, ``Emap`` 15 to 130
==============  ======  ==============================================

Framing errors
--------------

A line shorter or longer than ``pic_width``, a start of frame inside a frame,
or more lines than ``pic_height``, ends the frame's input. The encoder drops
input until the next start of frame and codes every pixel the frame still owes
as padding, a pixel whose every input sample is ``2^(bpc - 1)``, under the
frame's own configuration. Every slice is therefore still exactly its size.
