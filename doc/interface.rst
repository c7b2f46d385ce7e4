Uyuni-DCE interface
===================

The block has one clock and one reset. Pixels enter on a 144-bit AXI4-Stream
slave, the compressed stream leaves on a 64-bit AXI4-Stream master, and
software reaches the registers through an APB4 slave on the same clock. The
bitstream and every derived value are defined in the Uyuni-DCE codec
specification, which this note refers to as the specification.

Ports
-----

=================  =====  =====  ===================================================
Port               Dir    Width  Description
=================  =====  =====  ===================================================
``clk``            in     1      clock, 533 MHz in the reference flow
``rst_n``          in     1      reset, active low, asserted asynchronously
``psel``           in     1      APB4 select
``penable``        in     1      APB4 enable
``pwrite``         in     1      APB4 write
``paddr``          in     12     APB4 byte address
``pwdata``         in     32     APB4 write data
``pstrb``          in     4      APB4 byte strobes
``pprot``          in     3      APB4 protection, ignored
``prdata``         out    32     APB4 read data
``pready``         out    1      APB4 ready
``pslverr``        out    1      APB4 error
``s_axis_tvalid``  in     1      pixel beat valid
``s_axis_tready``  out    1      pixel beat accepted
``s_axis_tdata``   in     144    four pixels, see below
``s_axis_tuser``   in     1      start of frame, on the first beat of a frame
``s_axis_tlast``   in     1      end of line, on the last beat of every line
``m_axis_tvalid``  out    1      output beat valid
``m_axis_tready``  in     1      output beat accepted
``m_axis_tdata``   out    64     eight bytes, first byte in bits 7:0
``m_axis_tkeep``   out    8      byte valid, partial only on a packet's last beat
``m_axis_tlast``   out    1      last beat of a packet
``m_axis_tuser``   out    1      first beat of a frame (first beat of its header)
``irq``            out    1      level interrupt
=================  =====  =====  ===================================================

Pixel input
-----------

A beat carries four horizontally adjacent pixels, the leftmost in slot 0. Slot
``p`` occupies ``s_axis_tdata[36p + 35 : 36p]``, and component ``c`` of the slot
occupies bits ``36p + 12c + 11`` to ``36p + 12c``. Samples are LSB-aligned and
bits above ``bpc`` are ignored. Component 0 is R or Y, component 1 G or Cb,
component 2 B or Cr.

* 4:2:2: the chroma fields are read in even slots only.
* 4:2:0: even picture lines carry Cb in component 1 of the even slots, odd
  picture lines carry Cr in component 2 of the even slots. The last line of a
  picture with an odd line count carries both.

A line is ``pic_width / 4`` beats, the last with ``tlast``. The first beat of a
frame has ``tuser``. Lines can follow each other with no idle cycle (a cycle
with ``s_axis_tvalid`` low). The input is stalled (``s_axis_tready`` low) only
in these cases:

* the deal buffer of the column being fed holds ``dlim`` or more pixels not
  yet issued to the slice core (the ``tuser`` beat that starts a frame is not
  held by this limit), which happens at full input rate with fewer than four
  columns, in the first line of a frame that follows a frame with fewer
  columns, and while a slice core is stopped (see `Compressed output`_);
* a start of frame waits for the padding of a broken frame and, when the
  frame is to be coded, for a free active set and for the hold after a frame
  whose set has a larger ``D`` (see the specification's Latency section);
* reset.

A pixel counts as issued when the slice core takes its whole group, some
cycles after the beat that carried it, so the exact cycle of this stall is
not fixed at the ports. While the core runs, the stall does not come in a
cycle that starts with the column holding fewer than ``dlim - 9`` pixels, if
its pixels were issued in order, one per cycle, each no earlier than the cycle
in which its beat was accepted, and the pixel issued in that cycle is still
counted.

With four slice columns, lines of ``pic_width / 4`` beats arriving at full rate
and a link that accepts the configured rate, the deal limit does not stall the
input when the previous frame also had four columns. When a frame follows a
frame with fewer columns (``m'``), columns 0 to ``m' - 1`` can still hold the
earlier frame's last pixels. With ``dlim'`` and ``L'`` the deal limit and slice
width of the earlier frame's set, a four-column frame is then stalled for at
most ``dlim' - (m' - 1) x L' / 4 - 4`` cycles in its first line, and as many
idle cycles before its ``tuser`` beat avoid this stall. Nothing is lost
either way.

When the block is disabled at a start of frame, or no valid configuration has
been committed, the frame's beats are accepted and dropped and nothing is sent.

Framing errors
~~~~~~~~~~~~~~

A line with ``tlast`` before or after beat ``pic_width / 4``, a beat with
``tuser`` inside a frame, or a line beyond ``pic_height`` is a framing error.
The frame breaks at the beat with the early ``tlast``, at beat
``pic_width / 4`` of a line when that beat lacks ``tlast``, at the ``tuser``
beat, or at the first beat beyond ``pic_height``. A breaking beat of the first
two kinds is coded and padding starts after it. A ``tuser`` beat inside a
frame is not part of the frame, and padding starts at its position. A beat
beyond ``pic_height`` is dropped.

The frame's input ends at the breaking beat. The block drops beats until the
next ``tuser`` beat, codes the rest of the frame as padding pixels (every
input sample ``2^(bpc - 1)``) under the frame's own configuration, and raises
the sticky ``FRAMING`` status bit. Padding beats go in one per cycle from the
cycle after the breaking beat (for a ``tuser`` beat, after the cycle in which
it is first presented), and each waits under the deal limit as an input beat
does (see `Pixel input`_). The ``tuser`` beat that ended the frame is kept as
the start of the next frame. It is accepted in the cycle after the last
padding beat goes in, unless another of the stall reasons above holds in that
cycle. For the hold after a frame whose set has a larger ``D``, the last
padding beat counts as the broken frame's last input beat.

Beats of a dropped frame, and beats before the first ``tuser`` beat after
reset, never raise ``FRAMING``.

Compressed output
-----------------

Each frame is a 64-byte header packet followed by one packet per picture line,
laid out as the specification's output framing section describes. The block
sends a beat once its bytes are due and present. Once ``m_axis_tvalid`` is
asserted, the beat and its signals stay unchanged until accepted.

The link may stall at any time. Each slice core's rate buffer absorbs a
backlog of up to the derived lag budget (``DRV_LAG`` bits) beyond the
interleave backlog ``Bint`` of the specification's Derived values and one
64-bit beat. When the bits that are due but not yet taken by the link pass
``DRV_LAG + Bint + 64``, or the core's 32 slice records are nearly all in use,
the core stops at a group boundary, its deal buffer fills, the input stalls
and the sticky ``UNDERFLOW`` status bit is raised.

After a start of frame under a set with a smaller lag budget, the previous
frame's bytes can still exceed the new budget while the new frame is written.
The core then stops only when its rate buffer would run out of physical space
(``Rphys``), and ``UNDERFLOW`` is not raised. Nothing is lost or reordered in
either case.

Latency
~~~~~~~

With a ready link, the last bit of every group leaves at most ``D`` cycles
(``DRV_LATENCY``) after the first pixel of the group was accepted. ``D`` holds
while the idle cycles of every input line, before it and inside it, add up to
at most ``GAP``. Idle cycles before the first line of a frame do not count.
The stall in the first line of a frame that follows a frame with fewer columns
(see `Pixel input`_) counts as idle cycles of that line. The cycle of every
output beat depends on the configuration and the input timing only.

Reset
-----

``rst_n`` clears the whole block. There is no other reset, so no part of the
block, the register file included, can be reset alone. The release is
synchronized to ``clk`` through two flops, and the first cycle after the
synchronized release begins at the second rising edge of ``clk`` at which
``rst_n`` is high. While reset is asserted and until its synchronized release,
``s_axis_tready``, ``m_axis_tvalid``, ``pready`` and ``irq`` are low, so no
port accepts or offers a transfer. Every register
returns to its reset value, no configuration is valid, and a frame in progress
is dropped. After reset the input waits for a ``tuser`` beat (other beats are
accepted and dropped) and the output starts with a new header. An APB access
or an input beat in the first cycle after the synchronized release is served
normally.

Registers
---------

Registers are 32 bits at word-aligned byte addresses. Every access completes
without wait states: ``pready`` is high in the first cycle of the access phase.
During reset ``pready`` stays low, and an access held across the synchronized
release completes in the second cycle after it. Writes honour ``pstrb``.
``pslverr`` is raised, and the access has no effect, for an unmapped address, an
address that is not word aligned, and a write to a read-only register. Reads of
reserved bits return 0. A read has no side effect, so no field is cleared by
reading it.

=======  ===============  ======  =========================================
Offset   Name             Access  Purpose
=======  ===============  ======  =========================================
0x000    ``ID``           RO      ``0x55444345``
0x004    ``VERSION``      RO      ``0x00010000``, release 1.0
0x008    ``CTRL``         RW      enable and coding tools (pending)
0x00C    ``COMMIT``       WO      commit the pending registers
0x010    ``STATUS``       RO      configuration and frame state
0x014    ``IRQ_STATUS``   W1C     sticky events
0x018    ``IRQ_ENABLE``   RW      interrupt enables
0x020    ``PIC_SIZE``     RW      picture size (pending)
0x024    ``SLICE_SIZE``   RW      slice size (pending)
0x028    ``FORMAT``       RW      sample format (pending)
0x02C    ``RATE``         RW      target rate and line gap (pending)
0x030    ``RC_CTRL``      RW      rate control options (pending)
0x040    ``QP_TABLE0-3``  RW      QP table, 4 entries each (pending)
0x050    ``THRESH0-3``    RW      threshold fractions, 4 each (pending)
0x080    ``DRV_CHUNK``    RO      derived chunk size and groups per line
0x084    ``DRV_RATE``     RO      derived per-group rate
0x088    ``DRV_DELAY``    RO      derived drain and removal delays
0x08C    ``DRV_MUX``      RO      derived mux values
0x090    ``DRV_LATENCY``  RO      derived latency ``D``
0x094    ``DRV_BUFFER``   RO      derived buffer size ``BS``
0x098    ``DRV_LAG``      RO      derived lag budget
0x09C    ``DRV_DEAL``     RO      derived deal admission limit
0x0A0    ``DRV_SLICE``    RO      derived slice size in bits
0x0C0    ``FRAME_COUNT``  RO      frames sent
0x0C4    ``FRAME_BYTES``  RO      bytes of the last frame sent
0x0C8    ``FRAME_BITS``   RO      coded bits of the last frame
0x0CC    ``FRAME_STUFF``  RO      stuffing bits of the last frame
0x100    ``QP_HIST0-22``  RO      groups of the last frame per QP
=======  ===============  ======  =========================================

Fields
~~~~~~

=================  ======  =====================  ======  ===========================
Register           Bits    Field                  Reset   Meaning
=================  ======  =====================  ======  ===========================
``VERSION``        15:0    ``MINOR``              0       minor release
                   31:16   ``MAJOR``              1       major release
``CTRL``           0       ``ENABLE``             0       code frames
                   1       ``ICH_EN``             0       allow ICH mode
                   2       ``BP_EN``              0       allow block prediction
``COMMIT``         0       ``COMMIT``             0       write 1 to commit; reads 0
``STATUS``         1:0     ``CFG_STATE``          0       0 none, 1 busy, 2 valid,
                                                          3 error
                   11:8    ``CODE``               0       status code of the last
                                                          finished derivation
                   16      ``READY``              0       a ready set exists
                   17      ``SET0_BUSY``          0       active set 0 in use (see
                                                          `Configuration sets`_)
                   18      ``SET1_BUSY``          0       active set 1 in use
``IRQ_STATUS``     0       ``FRAMING``            0       framing error
                   1       ``UNDERFLOW``          0       link behind the lag budget
                   2       ``OVERFLOW``           0       virtual buffer overflow
                   3       ``CFG_ERROR``          0       derivation ended in error
                   4       ``FRAME_DONE``         0       last packet of a frame sent
                   5       ``CFG_DONE``           0       derivation ended valid
``IRQ_ENABLE``     5:0     same bits              0       enable per bit
``PIC_SIZE``       12:0    ``PIC_WIDTH``          1024    pixels
                   31:16   ``PIC_HEIGHT``         64      lines
``SLICE_SIZE``     10:0    ``SLICE_WIDTH``        256     pixels
                   22:16   ``SLICE_HEIGHT``       16      lines
``FORMAT``         3:0     ``BPC``                10      8, 10 or 12
                   5:4     ``CHROMA``             0       0 4:4:4, 1 4:2:2, 2 4:2:0
                   8       ``YCBCR``              0       0 RGB, 1 YCbCr
``RATE``           7:0     ``BPP16``              128     bits per pixel x 16
                   31:16   ``GAP``                0       most idle cycles of an
                                                          input line, before and
                                                          inside it (see
                                                          `Latency`_)
``RC_CTRL``        4:0     ``FLAT_QP``            2       QP ceiling of flat groups
                   12:8    ``FIRST_LINE_OFFSET``  4       signed QP offset, line 0
                   23:16   ``FLAT_THRESHOLD``     2       flatness range, 8-bit units
``QP_TABLEn``      8j+4:   entry ``4n + j``       below   QP for table index
                   8j
``THRESHn``        8j+7:   fraction ``4n + j``    below   threshold x 256 / BS
                   8j
``DRV_CHUNK``      10:0    ``CHUNK_SIZE``         0       bytes
                   24:16   ``GROUPS``             0       groups per line ``G``
``DRV_RATE``       5:0     ``RATE_Q``             0       ``rq``
                   24:16   ``RATE_R``             0       ``rr``
``DRV_DELAY``      9:0     ``DRB``                0       drain delay, slots
                   12:10   ``CREDIT``             0       slice-start credit ``J``,
                                                          groups
                   25:16   ``K``                  0       removal delay, groups
``DRV_MUX``        4:0     ``M``                  0       mux delay, groups
                   14:8    ``MAX_SE``             0       ``maxSe``
                   24:16   ``X``                  0       mux reserve, bits
``DRV_LATENCY``    11:0    ``D``                  0       cycles
``DRV_BUFFER``     15:0    ``BS``                 0       bits
``DRV_LAG``        16:0    ``LAG``                0       bits, two's complement
``DRV_DEAL``       9:0     ``DLIM``               0       pixels
``DRV_SLICE``      19:0    ``SB``                 0       bits
``FRAME_COUNT``    31:0    ``COUNT``              0       frames, wraps
``FRAME_BYTES``    31:0    ``BYTES``              0       header and line packets
``FRAME_BITS``     31:0    ``BITS``               0       group sizes with
                                                          padding, no stuffing
``FRAME_STUFF``    31:0    ``STUFF``              0       stuffing bits
``QP_HISTn``       26:0    ``GROUPS``             0       groups coded at QP ``n``
=================  ======  =====================  ======  ===========================

``THRESH3`` bits 31:24 are reserved. Reset values of the QP table, entries 0 to
15: 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 10, 12, 13, 14, 16. Reset values of the
threshold fractions, 0 to 14: 16, 32, 48, 64, 80, 96, 112, 128, 144, 160,
176, 192, 208, 224, 240. Table entries above ``QPmax`` act as ``QPmax``.

The reset table and ``FLAT_QP`` suit 10-bit input. A QP is an absolute step
size, so one QP is four times as coarse a share of the range at 8 bits as at
10, and a quarter as coarse at 12. We recommend these values for the other
depths, measured by ``corpus_depths_tables`` (``make test``) against the reset
values in ``corpus_depths``:

=====  =====================================================  ============
Depth  QP table, entries 0 to 15                              ``FLAT_QP``
=====  =====================================================  ============
8      0, 0, 0, 0, 0, 1, 2, 3, 4, 5, 6, 6, 8, 9, 10, 12       2
10     reset values                                           2
12     0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 13, 14, 16, 18, 20  4
=====  =====================================================  ============

The register header gives the register words as ``UDC_QP_TABLE*_BPC8``,
``UDC_QP_TABLE*_BPC12`` and ``UDC_RC_CTRL_BPC12``.

The derived registers hold the values of the last finished derivation. They
are defined only when that derivation ended valid (``CODE`` 0); after a
failure they can hold partial values. ``QP_HIST``, ``FRAME_BYTES``,
``FRAME_BITS`` and ``FRAME_STUFF`` hold the values of the last frame whose last
packet was sent, and ``FRAME_COUNT`` counts such frames, wrapping at 2^32.

Configuration sets
------------------

Software writes the pending registers (those marked pending in the register
table) and then writes 1 to ``COMMIT``. The commit copies every pending register
into the committed snapshot and starts the derivation on it, and ``CFG_STATE``
reads busy. The derivation takes ``Tderive`` cycles (see below). It ends valid,
and the snapshot becomes the ready set that the next start of frame will take,
or it ends with the first failing status code of the specification's
Validation section, and the older ready set, if any, stays ready. A commit
while a derivation runs discards that derivation, which publishes nothing.
Pending registers can be written at any time and never touch the snapshot or
the ready set. The ready set is taken by every later start of frame until a
newer derivation ends valid, so ``READY`` stays 1 until reset.

A start of frame takes the ready set into one of two active sets, and the set
stays with its frame until the frame's last packet has been sent. The first
frame coded after reset takes set 0. A later frame takes the free set when the
other is in use and, when both are free, the set that the previous coded frame
did not take. The set's ``SETn_BUSY`` bit reads 1 from the cycle after the
``tuser`` beat is accepted. A frame is coded and sent entirely under its own
set, even while the next frame is already being coded under another. A start
of frame to be coded waits while both active sets are in use.

A frame that is dropped (see `Pixel input`_) uses no active set. Its start of
frame is accepted at once, without waiting for a free set or for the hold of
the specification's Latency section, and waits only for the padding of a
broken frame.

Requests that meet in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==========================================  ====================================
Requests in the same cycle                  Outcome
==========================================  ====================================
commit and end of derivation                the ending derivation is discarded
                                            (no status, no ready set change,
                                            no interrupt) and the derivation
                                            restarts on the new snapshot
commit and start of frame                   the frame takes the set that was
                                            ready before the commit
end of derivation and start of frame        the frame takes the set that was
                                            ready before, or is dropped when
                                            none was, and the new set is ready
                                            from the next cycle
commit, end of derivation and start of      as the two rows above: the frame
frame                                       takes the older ready set and the
                                            derivation restarts
pending write during a derivation, its      independent, because the
last cycle included                         derivation works on the snapshot
                                            taken at its commit
pending write or commit during a frame      the frame keeps its active set,
                                            and only a later start of frame
                                            can take the new values
W1C clear and a new event on the same bit   the bit stays set
read of ``IRQ_STATUS`` and a new event      the read returns the bits held
                                            before the event, and the new bit
                                            stays set
``IRQ_ENABLE`` write and a new event        both take effect, and ``irq``
                                            follows the new bits from the
                                            next cycle
a frame's last packet and a start of        the set is free (``SETn_BUSY``
frame that waits for a free set             reads 0) from the second cycle
                                            after the cycle in which the
                                            frame's last beat is accepted on
                                            ``m_axis``, and the start of frame
                                            can be accepted from then on
==========================================  ====================================

Timing of configuration events
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Cycles are counted at the ports. A register write, including a write of 1 to
``COMMIT``, takes effect in the cycle after its APB access phase, which is the
first cycle in which the register holds the new value. A read returns the
value its register holds in the cycle of the read's setup phase. A start of
frame takes effect in the cycle in which its ``tuser`` beat is accepted
(``s_axis_tvalid`` and ``s_axis_tready`` high). A commit copies the pending
registers as they are in its access phase, so every earlier write is
included.

A derivation ends in cycle ``E = A + Tderive``, where ``A`` is the access
phase of its commit. A configuration that fails one of codes 1 to 7 ends
earlier, at ``A + Tcheck``. From cycle ``E + 1`` on:

* ``STATUS`` shows the new ``CFG_STATE``, ``CODE`` and ``READY``, and the
  derived registers hold the new values, so a read whose setup phase is in
  ``E + 1`` or later returns them;
* a valid result is the ready set;
* ``IRQ_STATUS`` shows ``CFG_DONE`` or ``CFG_ERROR``, and ``irq`` is high
  when that bit is enabled.

===========  ======  ================================================
Constant     Cycles  Derivation
===========  ======  ================================================
``Tderive``  442     the configuration passes codes 1 to 7
``Tcheck``   23      the configuration fails one of codes 1 to 7
===========  ======  ================================================

In the table above, a request meets the end of a derivation when it takes
effect in ``E``. A commit whose access phase is in ``E - 1`` therefore
discards the ending derivation, and the new derivation ends in
``E - 1 + Tderive``. A commit whose access phase is in ``E`` does not: the
ending derivation is published and the new one starts, so from ``E + 1``
``CFG_STATE`` reads busy while ``CODE``, ``READY`` and the derived registers
show the derivation that ended. A commit never changes the ready set itself,
so a start of frame in the cycle of a commit takes the set that was ready
before. A start of frame accepted in ``E`` or earlier takes the set that was
ready before, and one accepted in ``E + 1`` or later takes the new set. A
write of 1 to ``CFG_DONE`` or ``CFG_ERROR`` whose access phase is in ``E``
meets the new event and leaves the bit set, and one whose access phase is in
``E + 1`` clears it.

Interrupt
---------

``irq`` is high while any ``IRQ_STATUS`` bit is set together with its
``IRQ_ENABLE`` bit.

When a frame's last beat is accepted on ``m_axis`` in cycle ``L``,
``FRAME_DONE`` is set and ``FRAME_COUNT``, ``FRAME_BYTES``, ``FRAME_BITS``,
``FRAME_STUFF`` and ``QP_HIST`` show the frame from cycle ``L + 4``.
``FRAMING`` is set from the second cycle after the beat that breaks the frame
is accepted or, for a ``tuser`` beat inside a frame, first presented.
``UNDERFLOW`` and ``OVERFLOW`` follow events inside the slice cores and have
no fixed cycle at the ports.

Implementation constants
------------------------

=======================  =========  ===========================================
Constant                 Value      Meaning
=======================  =========  ===========================================
``Cpipe``                56         pipeline delay budget used in ``D``
``Rphys``                32,768     physical rate buffer per slice core, bits
slice cores              4
deal buffer              1,024      pixels per column
=======================  =========  ===========================================
