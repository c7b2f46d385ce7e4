Verification
============

The block is checked against the C++ reference model in ``dv/model``, which
was written from the specification alone. Where the model and the design
disagree, the specification decides which one is fixed. Expected values in
every test come from the model or from the specification's tables, never from
the design.

Reference model
---------------

The model is a transaction-level encoder and decoder of the whole codec: every
format, index colour history, block prediction, rate control, the mux word
order, the header and the framing. Its encoder takes the specification's
encoder decisions, so for the formats the design supports it produces the same
bytes as the design. Its own self-test (``make -C dv/model test``) recomputes
predictions, QPs, caps and stuffing with separate code and round-trips every
format. ``make test`` builds and runs it as the test ``model``, which fails
when the program does not build, exits non-zero or counts a failed check. It
also rewrites coded streams that the decoder must reject. A BP vector is
moved to reach before its line, and the ``10 110`` of a line's first BP group
becomes ``10 111``, once after groups chosen for BP below ``QPbp`` and once on
the vector that ended the line before. Each rewrite must fail the slice at
that group and give no picture. Validation follows the specification's order
of status codes. ICH or BP enabled in 4:2:2 or 4:2:0 gives code 6, and code 11
is reserved, so the model never raises it for the top level. Only a unit bench
that declares a format or tool missing (``ImplSupports``) still gets it.

Top-level testbench
-------------------

``dv/tb`` drives ``udc_top`` under Verilator with an APB4 driver, an
AXI4-Stream source (full rate, line gaps, random gaps, framing faults) and a
sink with ready patterns (always ready, random, stalls at line ends, long
stalls, ready one cycle in ``n``). During a frame a case can commit a new set,
write the pending registers without a commit, or commit a set that the model
rejects. The last two must leave the ready set as it was, so the frames that
follow are checked against it. Frames come from ffmpeg's lavfi sources listed in
``dv/tests/cases/corpus.txt`` and are made at run time. Every run checks:

* the model decoder, fed the design's bytes, reproduces the design's
  reconstruction of every group bit for bit;
* ``C(n) <= cap(n)`` and ``C(n) >= R(n - K)`` at every group;
* every slice is exactly ``SB`` bits with zero fill and every line packet is
  ``m x chunk_size`` bytes;
* every reconstructed sample is within its QP's error bound, and within the RGB
  bound for RGB input.

In 4:2:2 and 4:2:0 the reconstruction is compared for luma and for the chroma
units the group codes, and the design's write-back component mask
(``pred_lbuf_wr_comp``) must equal the set of units the decoder found in the
group. Chroma errors are measured at chroma sample positions. The source puts
random values into every chroma field the format does not read (odd slots,
and the other chroma component on a 4:2:0 line that carries one), so a design
that reads them produces wrong bytes. Subsampled frames are made by ffmpeg in
``yuv422p16le`` or ``yuv420p16le``, and 4:2:0 chroma row ``r`` feeds Cb on
picture line ``2r`` and Cr on line ``2r + 1``.

Each run prints its counts of ICH, BP, MAP and midpoint groups, taken from the
model decoding of the design's bits. A case can require modes (``modes=`` on a
point or ``expect modes=``), and a run that decodes no group of a required mode
fails, because it did not exercise what it was written for.

The design's bytes must equal the model encoder's, byte for byte, and the
first difference fails the test with its picture line, column and byte. The
testbench measures input stall cycles, the cycle of every output beat, every
group's departure against its deadline ``D`` and the PSNR of the model's decoding
against the source (ffmpeg's psnr filter). For a set with BP enabled in 4:4:4
it also prints the number of BP groups, how many of them lie among the groups
with a full search window (``k >= 13``, where group ``n - 2`` allows all 30
vectors), the groups for which the model encoder chose BP below ``QPbp``, and
the PSNR of the model encoder's own bits for the same set with BP off, decoded
by the model. A run can state BP targets on its ``measure psnr`` line
(``bp_gain``, ``bp_above``, ``bp_share``, ``bp_mean``, ``bp_loss``), and a
missed target fails the test. A PSNR target (``target=``) fails the test when
the mean PSNR of the run's frames that are not lossless is below it. The design is built
with its bound checkers, assertions on and a random initial state. An
assertion failure fails its test.

The initial state is chosen per run. By default every flop and every word of
the RAM wrappers' flop models starts random (``+verilator+rand+reset+2``
with the run's seed). ``INIT_STATE=0`` or ``INIT_STATE=1`` starts them all at
zeros or at ones, and a case named ``NAME_zeros`` or ``NAME_ones`` runs case
``NAME`` from that state. A run that differs between the three states reads
state before it is written. ``make test`` runs ``reset_first_cycle``,
``random_1`` and ``slice_first_groups`` from both fixed states, which adds
about 50 CPU seconds. These runs pass, but no planted fault has shown that
they catch state read before it is written (see `Unknown values at gate
level`_).

Tests are the case files in ``dv/tests/cases`` plus random seeds and the
unit tests. ``make test`` runs 124 cases, the model self-test and 49 unit
scenarios (8 of ``unit/rc``, 13 of ``unit/loop``, 12 of ``unit/smux``, 7 of
``unit/ich`` and 9 of ``unit/bp``), 174 tests in all. ``random_1`` to
``random_4`` draw 4:4:4, and ``random_formats_1`` to ``random_formats_4``
also draw 4:2:2 and 4:2:0 and, in 4:4:4, ICH and BP
each on or off. In both kinds every other 4:4:4 set of a case has ICH and BP
on together, so the tools meet the drawn rates, widths, column counts, source
gaps and sink patterns. A frame with a tool on takes its content from lines
that repeat with a period of 3 to 32 pixels in seven draws of ten, from a
five-colour frame (``palette``) in one, and from the rest of the corpus in two.
In ``repeat_lines`` the period changes on every line and in ``repeat_bands``
every four lines, with a phase that moves on every line. Both mix full-range,
reduced-range and noisy lines.
``random_chroma_1`` to ``random_chroma_4`` (``random 3 chroma``) draw only
4:2:2 and 4:2:0 YCbCr sets, and ``random_bp_1`` and ``random_bp_2``
(``random 3 bp``) only 4:4:4 sets with BP on and ICH on or off, whose frames
all take repeating lines. These two draws take the rate from the values the
drawn geometry validates with, the BP draw from the upper half of them, so a
draw is redrawn only when no rate fits. Slices of two or more columns start
at 32 pixels there. Three runs in ten start with a copy of their first frame that a
reset cuts at a drawn line. The tools, their content and the resets draw from
a generator of their own, so the rest of a seed's draw does not depend on
them. A random case prints its coded frames with ICH and BP on and the ICH and
BP groups the model decoded from the design's bits, and it fails when it codes
frames with BP on but no BP group. ``bp_reset_mid_traffic`` adds a reset under BP.

``dv/tests/known_issues.txt`` lists tests that are known to fail, with a
reason. Such a test still runs and is reported, but does not fail the run.

Corner cases from the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases below were written from the specification, the interface note and
the port list of ``udc_top`` alone, without reading the RTL. They run with
every check above, and the ones marked with ``check latency`` in their case
file also hold every group to ``D``.

==============================  ==================================================
Test                            Stimulus
==============================  ==================================================
``format_rate_edges_m1``        every format at every depth at 6 and 12 bpp, one
                                column at its narrowest legal width
``format_rate_edges_m4``        the same with four columns
``odd_widths_columns``          one to four columns with an odd number of beats
                                per line and a short last group
``picture_size_edges``          one 16 x 8 slice per frame, back to back, and a
                                1,024 x 64 slice in four columns
``tall_picture``                65,528 lines, the tallest picture at slice height 8
``rate_sweep_fine``             every third ``bpp16`` from 96 to 192
``rc_extremes``                 rate-control fields at the ends of their ranges
``range_extremes``              samples at 0 and full scale only (``extremes``)
``tools_narrow_slices``         ICH and BP in slices of 16, 20 and 28 pixels
``tools_rate_edges``            ICH and BP at 6 and 12 bpp at every depth
``subsampled_tall_slices``      4:2:0 and 4:2:2 slices of 63 and 64 lines, three
                                slice rows
``gap_at_limit``                the largest legal line gap, used on every line
``source_sparse_beats``         an idle cycle before every beat or half of them
``source_long_idles``           idle runs of up to 3,000 cycles inside lines
``sink_slice_end_stalls``       stalls after a header, at slice-row ends and at a
                                frame change, and a link ready one cycle in two or
                                four
``slow_link_formats``           a link ready one cycle in ten, with a set change
                                and a reset while output is held
``partial_beats_backpressure``  line packets ending in a partial beat
                                under a slow or stalling link
``underflow_frame_change``      stalls beyond the lag budget into a new set
``lag_drop_backlog``            a backlog above the next set's smaller lag budget
``zero_stall_m4_mix``           no input stall with four columns over formats,
                                widths and tools
``frames_format_chain``         format, depth, columns and tools changed at every
                                start of frame
``set_wait_commits``            a new set per small frame while both active sets
                                are held by a slow link
``tiny_frames_random_link``     ten 16 x 8 frames into a slow random link
``apb_writes_mid_frame``        pending writes, a commit of the same set and
                                rejected commits during frames
``framing_error_formats``       framing faults on first and last lines in
                                subsampled and tool sets
``framing_column_edges``        faults on column and line boundaries
``dropped_frame_faults``        faulty frames of another geometry dropped by a
                                disabled set
==============================  ==================================================

``random_21`` to ``random_24`` and ``random_formats_21`` to
``random_formats_24`` draw three runs each from further seeds. The
``extremes`` frame is kept out of the random draws, so the random cases keep
their content.

Constant latency
~~~~~~~~~~~~~~~~

The latency sweeps vary one parameter at a time under one set with ICH and BP
on and count the distinct ``D`` values and output timelines (the cycle, keep
and last of every output beat, counted from the first input beat). Each sweep
must show exactly one of each, and every group must leave within ``D``.

======================  =====================================================
Case                    Parameter and points
======================  =====================================================
latency_sweep_content   content: flat, gradients, text, glyphs, periodic,
                        noise, test pattern
latency_sweep_qp        QP level: table held at 0, at QPmax / 2, at QPmax,
                        periodic frame
latency_sweep_hits      history hits: none (flat), 128 of 11,008 groups
                        (colour bars), test pattern, text, glyphs, each
                        after the first with at least one ICH group
latency_sweep_mode      prediction mode: MAP (flat), BP (periodic), midpoint
                        (noise), ICH (glyphs), each with a group of its mode
latency_sweep_420       4:2:0 content with the tools off
======================  =====================================================

The ``periodic`` frame repeats a hashed pattern at horizontal periods of 5, 9,
13 and 17 pixels, one per 256-pixel band, and changes it at every second
line, so that BP wins over MAP.
``timeline_sweep`` checks the same with the tools off over five frames and
three table levels. Before it checked the timeline it only printed it, and
``make test`` showed one timeline and one ``D`` over its 15 runs.

Each point of ``latency_sweep_qp`` must also hold the QP level it is named
for (``check qp_level``). A group that is not flat and not on a slice's first
line takes its QP from the table, and the guard can only raise it. In the
model's trace none of these groups may sit below the level, at least half of
them must sit exactly at it (``expect qp_share=50``), and the block's
``QP_HIST`` must hold the model's count at the level and below it. Each point
prints its share.

The sweep codes the periodic frame, whose groups code well below the rate at
QP 0 at 8 bpp and 10 bpc, so the guard seldom lifts them. In the model's
trace 9,164 of the 10,200 groups that take their QP from the table stay at
QP 0 (89.8%), and all of them stay at QP 9 and at QPmax. The mixed frame,
which the sweep used before, kept only 5% of its groups at QP 0 and 13% at
QP 9, so those points did not hold their parameter.

Picture quality
~~~~~~~~~~~~~~~

``corpus_8bpp`` codes the RGB corpus at 10 bits and 8 bpp with ICH and BP on
and fails when its mean PSNR is below the target of 40 dB. It printed a mean
of 43.29 dB. The frames below 40 dB are noise (24.6 dB), film grain
(28.8 dB), cellular automaton (30.4 dB), text (36.7 dB), glyph pattern
(32.2 dB) and the mixed frame (28.4 dB). The test patterns, bars, gradients,
ramps and flat field are between 51.3 and 65.3 dB. ``corpus_subsampled``
prints 49.8 dB for 4:2:2 and 58.6 dB for 4:2:0 at 10 bits, without a target.

The QP table and ``FLAT_QP`` hold absolute QPs, and one QP is a larger share
of the range at 8 bits than at 10 and a smaller one at 12. The reset table
suits 10 bits, so at 8 bits it quantizes about four QPs too coarsely, and at
12 bits it never goes above QP 16, six below ``QPmax``, which leaves a full
buffer to the guard alone (per-group traces of the model showed up to QP 22
there). The interface note recommends a table per depth. ``corpus_depths``
(reset values) and ``corpus_depths_tables`` (recommended values) print both
(RGB, 8 bpp, ``make test``):

==========  ==============  ==============  ==============  ==============
Frame       8-bit, reset    8-bit, table    12-bit, reset   12-bit, table
==========  ==============  ==============  ==============  ==============
testsrc2    48.29           53.28           60.17           58.50
smptebars   51.21           52.47           74.66           72.51
gradients   48.57           48.79           46.23           49.41
noise       21.02           25.29           22.42           24.52
text        36.40           37.16           24.74           36.02
glyphs      22.44           43.44           40.67           36.23
mixed       25.23           29.65           26.43           28.79
mean        36.17           41.44           42.19           43.71
==========  ==============  ==============  ==============  ==============

At 12 bits in one column of width 1,024 the reset table still scores higher
than the recommended one on the model (50.77 dB against 49.90 dB at 8 bpp).
The glyph pattern is decided almost entirely on the first line of
each slice, which has no line above and an empty history.

Block prediction
~~~~~~~~~~~~~~~~

``bp_periodic`` codes the ``periodic`` frame at 8 bpp and 10-bit RGB in four
columns of 256, once with the history off and once with it on. With the
history off BP must code more than half of the groups with a full search
window and gain at least 3 dB over BP off. With the history on it must stay
above BP off. ``corpus_8bpp`` checks that the mean of its RGB frames with BP on
is at least the mean with BP off and that no frame loses more than 0.5 dB.
``bp_reset_mid_traffic`` resets the block inside a frame that runs in BP and
then codes BP frames from a new header.

The figures below are the model's own bits, decoded by the model and scored
by ffmpeg as ``dv/model/corpus_psnr.py`` does. They were taken before the BP
estimate counted the prefix of a unit coded against a predicted size of 0.
With that estimate the design's bits equal the model's in every frame of both
tests. ``bp_periodic`` prints the two ``periodic`` rows unchanged.
``corpus_8bpp`` prints an RGB mean of 43.29 dB against 43.28 dB with BP off,
with no group of the corpus coded in BP mode and no frame below its BP-off
figure, and 36.69 dB for ``text`` against 36.53 dB (+0.16 dB). That gain
comes from groups chosen for BP whose BP size loses to midpoint or ICH mode,
so that they are not coded with MAP. This is read from the mode rule and was
not traced group by group. The other rows were not run again.

==============  =======  =========  ==========  =========  ================
Frame           History  BP on      BP off      BP groups  Full window
==============  =======  =========  ==========  =========  ================
periodic        off      35.63 dB   20.78 dB    9,392      8,656 of 9,344
periodic        on       39.36 dB   30.77 dB    1,326      1,321 of 9,344
text            off      19.83 dB   19.24 dB    227        202 of 9,344
glyphs          off      12.47 dB   12.05 dB    700        660 of 9,344
text            on       36.66 dB   36.53 dB    6          6 of 9,344
RGB corpus      on       43.29 dB   43.28 dB    8          8 of 102,784
mean
==============  =======  =========  ==========  =========  ================

Every other RGB frame of ``corpus_8bpp`` is within 0.01 dB of its BP-off
figure, and ``testsrc2_yuv`` is unchanged. Away from the set the targets are
given for, ``dv/model/corpus_psnr.py`` on the model of this release, with the
history on, gave these changes of the mean of the eleven RGB frames with BP
on against BP off (a worst frame of 0.00 dB means no frame lost):

=====================  ===========  ===================  ===================
Set                    Mean         Worst frame          periodic, history
                                                         on
=====================  ===========  ===================  ===================
8-bit, 8 bpp           -0.01 dB     cellauto, -0.10 dB   26.84 / 26.10 dB
12-bit, 8 bpp          +0.13 dB     0.00 dB              41.17 / 30.10 dB
10-bit, 7 bpp          -0.07 dB     text, -0.50 dB       23.32 / 23.74 dB
10-bit, 12 bpp         +0.02 dB     0.00 dB              55.15 / 54.28 dB
=====================  ===========  ===================  ===================

We kept ``QPbp``. On ``periodic`` the model encoder chose BP for 677 groups
with the history off and 6,184 with it on whose own QP was below ``QPbp``, and
coded them in another mode (MAP, midpoint or ICH), so BP does switch itself
off as the buffer drains. A
model copy without the floor gained 0.10 dB with the history off and lost
0.03 dB with it on, which does not pay for the larger ``maxSe`` that BP groups
below ``QPbp`` would need.

The ``periodic`` frame and the corpus were used to choose the decision's mode
bits, margin and ties, so they are no independent check of them. At 7 bpp
BP loses 0.42 dB on ``periodic`` with the history on and 0.50 dB on
``text`` (the table above). Row E6 of the design review (padded pixels
predicted like real ones) is open.

Start hold after a framing error
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After a broken frame the hold of ``D_prev - D`` cycles counts from the end of
the padding, which the ports do not show. ``frames_smaller_d`` therefore runs
each broken frame twice. In the reference run it is followed by a frame of
equal ``D``, offered before the padding can be in, and we take the cycle before
its acceptance as the padding's last cycle, as after a last input beat. In the
second run it is followed by a frame of smaller ``D``, whose start of frame
must be taken exactly ``D_prev - D`` cycles after that cycle.
Both runs share the configuration and input timing up to the broken frame's
end, so the padding ends in the same cycle.

Link stall at the smallest lag budget
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A core codes at most one group every 3 cycles and a group adds at most
``ceil(B / G)`` bits to its rate buffer, so the budget allows a link stall of
``3 x lag / ceil(B / G)`` cycles, rounded down. ``stall_margin`` runs the set
with the smallest budget (7,098 bits, one column of width 1,024, 4:2:0 YCbCr
at 12 bpc, ``bpp16 = 188``), which allows 591 cycles. ``stall_margin_bp`` runs
the smallest budget with BP on (7,126 bits, the same width in 4:4:4 RGB at
12 bpc, ``bpp16 = 188``), which allows 593 cycles. A stall after a given
packet runs exactly like any longer one until it ends, so one stall of 4,000
cycles shows the first cycle of ``UNDERFLOW``, and shorter stalls step down
from there to the longest one that leaves it clear. The allowed stall must
pass every check with ``UNDERFLOW`` clear. After packets 3, 9 and 14 the
longest stall without ``UNDERFLOW`` was 661 cycles in ``stall_margin``, a
margin of 70 cycles, and 664 cycles in ``stall_margin_bp``, a margin of 71
cycles (``make test``).

With two or three columns a column's lag budget also covers the interleave
backlog ``Bint``, which is ``(m - 1) / m`` of a chunk because column ``c``
runs ``c x L / m`` cycles behind column 0. ``stall_margin_m2`` (two columns of
768, 10-bit RGB at 8 bpp, where ``B / G`` is exactly 24 bits) and
``stall_margin_m3`` (three columns of 1,024) run the same steps after packets
3 and 9. They also run the stall that a lag budget with a quarter chunk of
backlog per earlier column would allow, and that stall must raise
``UNDERFLOW``. At the end of a packet column 0 already holds about ``Bint``
due bits of its next chunk, and the longer stall adds more than ``lag + 64``
bits to them. At m = 2 no stall after packet 14 is run, because the frame
then has too few groups left for a stall of 4,000 cycles to reach the stop.

===================  ========  ===========  =========  ================
Case                 Allowed   Longest      Margin     Quarter-chunk
                     stall     without                 stall
                               UNDERFLOW
===================  ========  ===========  =========  ================
``stall_margin_m2``  2,464     2,553        89         2,656, raised
``stall_margin_m3``  1,952     2,051        99         2,123, raised
===================  ========  ===========  =========  ================

The figures are cycles from ``make test``, the same after both packets.

Input stall with fewer than four columns
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With a never-idle source and m = 2 or 3 the cores set the input rate. A core
that never waits codes a line of ``L`` pixels in ``L`` cycles, so ``F``
frames of ``H`` lines take ``F x H x L`` cycles at the input, and the input
stalls for that less its ``F x H x m x L / 4`` beats. ``latency_m123`` allows
64 cycles more for the pipeline at the ends of the run (``expect
stall_max``), 4,160 cycles at m = 2 and 2,112 at m = 3, and measured 4,082
and 2,029 (``make test``). We also counted the admission rule cycle by cycle
with a short script that is not in the tree, for delays of 1 to 9 cycles
from acceptance to issue. It gave 4,072 to 4,094 and 2,014 to 2,047 with
``dlim``, and 7,552 to 8,256 and 4,992 to 6,048 with a limit of a quarter
line per earlier column.

Frame changes
~~~~~~~~~~~~~

A run with ``expect join=N`` prints, for every core, the write-back of a
frame's last group and of the next frame's first group, and fails unless some
core writes them at most ``N`` cycles apart. ``line_store_spill`` sends a 4:2:2
or 4:2:0 frame whose chroma lines are ``12n + 6`` samples long (L = 36, 60 and
252), then at once a 4:4:4 frame of equal ``D``. Its log shows no idle cycle
between the frames at the input and, on every core, the first 4:4:4 group
written 3 cycles after the last subsampled group, one cycle after that
group's spill word.

``rbuf_smaller_drb`` follows a set of ``Drb`` 694, near the largest, at once
with sets of smaller ``Drb``: a 1,012- or 852-pixel slice with a line gap
near 290 cycles in the set and at the input, two columns of 424 with a gap,
no gap, and slices of 16 and 100 pixels. Every group must meet its ``D``.
``rbuf_drb_timeline`` runs the gap pair over three content pairs and must show
one output timeline. The ports do not show whether the rate buffer's next
slice started with more than one term due. The rate buffer checker's cover
point ``lead_terms_c`` (two or more terms of the next slice due when the
oldest slice is done) held 5 times in ``rbuf_smaller_drb``, 3 times in
``rbuf_drb_timeline`` and twice in ``frames_smaller_d``, read from the
counter files of a coverage build at seed 1. No test fails when it is not
reached there, and ``mux_drb_drop`` in ``unit/smux`` is the check that does
(see `Unit testbenches`_). The case in which every term of the next slice is
already due at the hand-over cannot be reached through the ports by our
count, and ``spare_done_c`` (the spare moving on to a later slice) held in
none of these runs. We took 200,000 random pairs of valid sets, groups every
3 cycles and the new frame at its earliest start after the hold, and the old
slice's drain always ended at least 130 cycles before the new slice's last
term fell due.

Entropy coder wait and groups in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ec_slice_end_carry`` makes a slice's last group wait in the entropy coder.
Its picture (``slice_end_spike``) is flat YCbCr 4:4:4 with a luma spike on the
last pixel of every 64 pixels, whose sign alternates by line. At 12 bpc the
lone real pixel of a slice's last group then codes 51 bits in MAP mode at QP
0. The rates were chosen from the model's group trace so that substream 0 of
that group ends 65 bits past the start of its open word, in four runs of
slice width 64, 256 and 1,024 with one or four columns and three slice rows.
The carried last word holds the next slice's first group for one cycle.

The counter files of the coverage build that ``make test`` uses, run at seed
1 on the six cases named here (``dv/run_tests.sh --only``), give these counts.

=================================  ======================  ====================
Cover point                        ``ec_slice_end_carry``  Other cases run
=================================  ======================  ====================
``deferred_word_c`` (wait)         14, every slice change  0
``flight_full_c`` (8 in flight)    0                       14, in
                                                           ``rbuf_smaller_drb``
                                                           (16- and 100-pixel
                                                           slices)
``flight_near_c`` (7 in flight)    every run               every run but those
                                                           of ``random_1``
=================================  ======================  ====================

The other cases are ``rbuf_drb_timeline``, ``rbuf_smaller_drb``,
``stall_margin``, ``chroma_420`` and ``random_1``. Eight groups in flight, the
budget's ``FlightIssued``, were reached only outside a wait, in the narrow
slices of ``rbuf_smaller_drb``, and ``flight_a`` held. ``wait_slice_first_a`` and
``wait_kept_a`` held in every wait.

The rate buffer's checker had a cover of more loop exits in the 20-cycle
window of a waiting group than the budget. It was written when the budget
was counted over the shorter window, and we removed it because the situation
can no longer arise. ``FlightIssued`` is now counted over the 20-cycle window
from the densest cadence, a short gap, five full gaps and a short gap (8
issues in 18 cycles), and a ninth issue needs a full gap more, 21 cycles in
all. The budget reached inside a wait would be ``flight_full_c`` of the
entropy coder's checker, which counts the wait.

The rate buffer's hold budget of 10 groups in flight is these 8 issued
groups plus a new slice's first request and a spare, and those two are not
asserted. The 8 is computed in ``udc_pkg`` from the unit latencies, with the
slice core's port register, the registered stop and the wait of a slice's
first group behind a carried last word included. Every run asserts it as
loop exits per 19-cycle window (``flight_bound_a``) and as groups counted
from loop exit to lengths in the entropy coder's checker (``flight_a``). The
mux latency and the store cycle are taken from their units there and are not
asserted.

Corner cases
~~~~~~~~~~~~

Each corner case of the requirements has a named test whose log shows that
the case happened.

=============================================  =================================
Case                                           Test and what its log shows
=============================================  =================================
first group of a slice, every column and row   ``slice_first_groups`` (4:4:4,
                                               one to four columns, four slice
                                               rows, first-line offsets),
                                               ``slice_first_groups_subsampled``,
                                               ``slice_first_groups_tools``:
                                               QP, mode and pixel 0 of every
                                               slice's first group
busy region after a flat one, buffer nearly    ``busy_after_flat``: ``F(n)``
full                                           against ``cap(n) - R(n - K)``
                                               at each slice's first
                                               flat-to-busy change and its
                                               peak, which must reach 90%
4:2:0 with an odd line count                   ``chroma_420`` (one slice row of
                                               odd height and three rows)
register write mid-frame                       ``commit_mid_frame``: each frame
                                               matches the model under its own
                                               set, header included;
                                               ``apb_writes_mid_frame``:
                                               pending writes and rejected
                                               commits leave the ready set
link backpressure at the end of a line         ``backpressure_line_end``,
                                               ``sink_slice_end_stalls`` (after
                                               a header, at slice-row ends and
                                               across a frame change)
spilled chroma word at a frame change          ``line_store_spill``: input
                                               cycles of both frames, and the
                                               write-back of the last and
                                               first group on every core
link stall at the smallest lag budget, and at  ``stall_margin`` and
the smallest with BP on                        ``stall_margin_bp``: allowed
                                               stall, longest stall without
                                               ``UNDERFLOW`` and the margin
reset alone, in mid-traffic, and an access in  ``reset_phases`` (idle, input,
the first cycle after it ends                  output held by the link,
                                               derivation, APB access phase),
                                               ``reset_pulse``,
                                               ``reset_first_cycle``,
                                               ``reset_mid_traffic``: the
                                               reset cycles and the cycles of
                                               the first access and start of
                                               frame
=============================================  =================================

Five cases reach states that the draws do not. ``slice_records_stall`` holds
the link for 30,000 cycles behind 40 slice rows of 1,024-bit slices and
expects ``UNDERFLOW``. By the model's figures the core runs out of its 32
slice records before the lag budget, which the ports do not show. ``tables_unordered`` programs thresholds and QP tables out of
order. ``reset_two_sets`` resets the block while one set's frame waits on a
slow link and the next frame is coded under the other set.
``tools_tall_slices`` runs ICH and BP in slices of 61 and 64 lines over two
and three slice rows with link and source gaps. ``faults_sets_held`` puts
framing faults into consecutive small frames, one of a single beat, while
both sets are held and ``D`` rises and falls between them.

``frames_sof_one_column`` and ``frames_sof_columns`` send six frames back to
back with no idle cycle at any start of frame, at one, two and four columns,
with the latency check on. The beat that starts a frame is taken whatever
column 0 still holds of the previous frame, so we checked that no group is
late there. In a run of seed 1 with every group's slack printed, the first
groups of column 0 after a frame boundary kept at least 38 cycles at one
column and 51 at two or four, about 8 fewer than the other columns' first
groups. CI checks only each run's least slack. The specification's latency
argument bounds the deal-buffer wait by ``dlim`` and does not count these
cycles.

The block has one reset, ``rst_n``, so "each reset" is that pin in each
phase. A start of frame offered in the first cycle after the release is taken
and dropped, because reset leaves no valid set, and no core may code a group
for it. A commit written in that cycle derives the reset values and ends
``Tderive`` cycles later. ``reset_pulse`` holds ``rst_n`` low for a single
cycle during input, because the interface sets no shortest reset, and it
passes. A reset of one or two cycles drops groups that a deep ``$past`` in
the predictor's checker still holds, so that checker's latency assertions
(``exit_latency_a`` among them) stay off for 16 cycles after each release.

Unit testbenches
----------------

Only the hardest units have their own testbench, driven with values from the
model: the rate controller (``dv/unit/rc``), the predictor with its line store
and colour history (``dv/unit/loop``), the substream multiplexer with the rate
buffer (``dv/unit/smux``), the index colour history (``dv/unit/ich``, against
the model's history search and update) and block prediction (``dv/unit/bp``,
against the model's BP decision). The history and BP benches fail a scenario
that never reached one of the cases it was written for. Among them are the
index ranges the scenario names, a hit at every QP, padded groups, two and
three equal colours in a group, every vector from 3 to 32
(``bp_vectors_l1024``), ties between vectors, equal BP and MAP estimates, a
new vector lost to its mode bits, a run kept where a new vector would lose, a
run broken by a changed vector, a win held back for entry, first lines and
gating.

The two ``bp_sum_edges`` scenarios of ``unit/bp`` drive the widest sum of the
estimate, ``D + h``. Their lines keep a BP run on vector 3 and step one
component at two groups, once against both predictors and once in the line
above, where only MAP sees it. The steps put ``D + h`` at ``2^13 - 1``, at
``2^13`` and at its largest value for every QP and component, in 8-, 10- and
12-bit RGB and 12-bit YCbCr. A run fails when it never reached the largest
luma and chroma sums of each set, and in 12-bit RGB when it never reached
the sums at ``2^13 - 1`` and ``2^13`` or a run decision in either direction
whose win a sum wrapping at ``2^13`` would change. We ran ``unit/bp`` once on
a copy of ``rtl/`` whose ``D + h`` is 13 bits wide. ``bp_sum_edges_12``
failed at the first sum of ``2^13`` (12-bit RGB, QP 0, coded Co 8,191
against 0 at group 14 of line 1), where ``use_bp`` of group 16 was 1 against
the model's 0, and every other scenario passed.

``mux_drb_drop`` in ``unit/smux`` follows a set of ``Drb`` 77 with one of
``Drb`` 42. From its own drain schedule the bench counts, for every slice
end, the terms of the next slice already due in the slot that makes the
older slice's last term due. The scenario fails unless some slice end finds
8 or more, and it finds 33 of the next slice's 128. The same count gives 3
in ``mux_420``, all 272 in ``mux_sets`` and 45 in ``mux_tail_pairs`` in
``make test``, and the checker's cover point ``lead_terms_c`` held once in
each of these four runs (seed 1).

Three scenarios are written for one internal case each. The ports do not
show the case, so we confirmed the reach once on a copy of ``rtl/`` with a
``$display`` at the case, seeds 1 to 4:

====================  ==========================================  ===============
Scenario              Case                                        Reached
====================  ==========================================  ===============
``mux_tail_pairs``    two steps popped in one cycle while the     7 to 9 times
                      fourth comes from the step queue's array
``mux_record_race``   a slice record written in the cycle the     1 (one ahead)
                      fetch finishes the slice one or two ahead   and 3 or 4 (two
                                                                  ahead) times
``rc_stuffed``        the pair's rate as the tightest of the      272 times
                      guard's two-group limits                    (seed 1, before
                                                                  this release)
====================  ==========================================  ===============

In ``mux_tail_pairs`` every group is at the padded minimum except the first
half of those whose steps wait for the slice end, which take ``Smax`` at
12 bpc. Their steps drain slower than the queue fills, so the small steps
behind them leave two a cycle. ``mux_record_race`` runs 16- to 24-pixel
slices and holds the link from one slice's last lengths to a drawn cycle near
the end of the next slice or the one after it (the hold is dropped when the
input is stopped). ``rc_stuffed`` sets every table entry and the flatness QP to
``QPmax``, so groups code below the rate and the fill stays at ``R(n - K)``.

The benches write ``cfg_sets`` directly, between frames as well. The rate
controller, loop and mux benches raise ``cfg_sets_load`` for a set in the
cycle it changes, as the configuration unit does in the cycle after a bind.

Mutants
-------

``dv/mutants/mutants.tsv`` is a table of deliberate test bugs: one-line faults
drawn with ``shuf`` by ``draw_mutants.py`` across the units, half in control
logic, each with the test expected to catch it. The table was committed before
any mutant ran. ``run_mutants.sh`` applies each fault to a copy of ``rtl/``,
never to the design itself, and runs its test. A build error is not a kill.
The rows of the units listed in ``units_in_ci.txt`` run in CI, which is now
every unit. A row leaves the table only when its line is gone or it does not
build, and later draws only add rows. A survivor proved equivalent is
listed in ``equivalent.txt`` with the command that proves it (``equiv.sh``).
``make mutants`` runs these proofs too, each under ``EQUIV_TIMEOUT`` seconds
(1,800 by default, doubled by ``.ci/run`` under eight cores), and a proof
that fails, times out or cannot run fails the step. At most two survivors are
waived, in ``waivers.txt``, each with its reason.

A row needs only the build that holds its file and only its test: the
top-level harness for a row checked by a case, or the one unit bench that
checks it. The runner therefore makes one copy of ``rtl/`` per build target
and rewrites every row's line in it as a choice between the old and the new
text on ``udc_mutant_pkg::selected``, which the build reads from the
environment variable ``UDC_MUTANT`` at the start of a run (zero keeps every
old line). An ``if`` condition becomes a select between the two conditions,
each reduced to one bit, a continuous assignment a select between the two
right-hand sides, and a procedural assignment an ``if`` on the select around
the two statements. One build then serves every row of its target, and each
row is one run of its test with its number selected. Rows whose line has
another shape, or lies in a function that a parameter calls (the select has no
value at elaboration), get a copy and a build of their own, and so do all
rows of a target whose select build fails. Today these are m22, m26 and m29
in ``smax_row`` of the rate controller's package.

Each target's build must pass its tests with no mutant selected before any row
runs. The builds, the proofs and the row runs share the job count, which
follows ``nproc``. Rows with a build of their own start first, then the
others by the base run of their test, longest first. A
test that hits its wall-clock limit (``TEST_TIMEOUT``, or ``UNIT_TIMEOUT`` per
unit scenario) is no kill and fails the step. The testbench's cycle watchdog
is a kill. A top-level run ends 5,000 cycles after its first checker failure,
because m52 (every packer group carries) fails the entropy coder's checker in
every cycle, and its ``random_1`` run was still going at cycle 362,201 when it
hit the 1,500 s limit on a loaded machine.

In the first run with select builds, the rows gave the results of the builds
per row: 51 killed and the six known survivors (m02 and m21 waived, m12, m50,
m51 and m60 listed as equivalent). The base runs of the six catching tests
took 48 s of CPU in all (``cfg_derive_sweep`` 26 s), so the row runs cost
little next to the builds. That run was on an eight-core machine loaded to an
average near 40, where the step took 70 minutes, the proofs of m12, m50 and
m60 ran past their limit and m51's took 55 s. The ``.ci/run`` of e7b922e ran
all 60 rows of the table in 4,369 s on eight jobs: 54 killed, m12, m50, m51
and m60 proved equivalent, and m02 and m21 waived. The ``.ci/run`` of 63cf05b ran the 59
rows left after m23's line was removed in 647 s: 53 killed, the same four
proved equivalent and the same two waived.

History of the table:

* The rate buffer's mutant m05 (the fetch stops packing the next slice's first
  bytes into the row that ends a slice) survived every test until
  ``unit/smux`` checked the offer on every link type against the bytes due,
  with slices that end off an 8-byte boundary (``mux_odd_ends``).
* Rows whose line was removed by later design changes (m08, m17, m25) left
  the table, and three rows were drawn to replace them.
* Four rows each were drawn for the colour history and block prediction with
  ``--unit``. Rows of the rate controller follow their lines into
  ``udc_rc_pkg.sv`` after its split.
* Rows m43 to m62 were drawn with ``--file`` for the eleven files that had
  none: the status unit, the line store and its lane, the front end's deal and
  colour conversion, the entropy coder's packer, the rate sequence, the rate
  buffer top, the rate controller's set registers, the configuration top and
  the predictor top. Each file got its first control and first datapath line
  of the shuffled order. The configuration and predictor tops have no datapath
  line to draw.
* The byte ring of the rate buffer and the single-stage status accumulation
  removed the lines of m31 and m44, which left the table. m63 was drawn with
  ``--file`` to keep a datapath row in the status unit. m37 follows its line,
  which is indented one level deeper since the history's last lookup meets the
  QP in the select.
* The history unit was split into ``udc_ich_lookup`` and ``udc_ich_store``.
  m37 follows its line into the lookup and m35, m36 and m38 into the store, and
  no line of the history was lost. m64 to m67 were drawn with ``--file``, one
  control and one datapath row for each half. m65 masked the entries below the
  pick of the select, and it left the table when the select became a tree of
  pairs. A draw with ``--file`` finds no datapath line of the lookup past m37,
  so it has no replacement. ``unit/ich`` kills the seven history rows (m35 to
  m38, m64, m66 and m67) on the split.
* The lookup half was split again, into ``udc_ich_match``, ``udc_ich_window``
  and ``udc_ich_select``. m37 follows its line into the select, where the
  slot's least QP is read as ``least[k]``, and m64 follows its line, unchanged,
  into the window part. The store rows (m35, m36, m38, m66 and m67) moved by a
  few lines. No line of the history was lost. ``unit/ich`` kills all seven
  history rows on the new split.
* Rows m05, m09 and m34 follow their lines, which moved when the rate
  buffer's schedule and store took their record fields into flops.
* m64 follows its line, which moved when the lookup decode of the match and
  window parts went into ``udc_ich_pkg.sv``.
* The store rows (m35, m36, m38, m66 and m67) follow their lines, which moved
  up seven lines when the store took its luma trim from ``udc_ich_pkg.sv``.
* m23 left the table when the mux's plan replaced its chained run sum with
  capped run ends, which removed its line. No row was drawn to replace it.
  The rows of the rate controller's set registers, the line store, the mux
  and the rate buffer follow their lines, which moved in this release's
  changes to those units, and m48 names the line store's new window pick.

==========  ================================================  ==================
Row         Fault                                             Result
==========  ================================================  ==================
m43         statistics of the wrong set cleared at frame end  killed (random_1)
m45         chroma unit 0 not taken as line first             killed (unit/loop)
m46         chroma remainder adds the position                killed (unit/loop)
m47         line store queue pushed without a fetch           killed (unit/loop)
m48         window pick ANDs instead of ORs                   killed (unit/loop)
m49         chroma of the join taken from the wrong word      killed (framing_error)
m50         read top takes the chroma word on a tie           proved equivalent
m51         packer fills one word too many                    proved at the contract
m52         packer starts with a carry                        killed (random_1)
m53         rate sequence restart inverted                    killed (unit/rc)
m54         rate remainder subtracted                         killed (unit/rc)
m55         pending groups count up on a due increment        killed (unit/smux)
m56         due bytes count down                              killed (unit/smux)
m57         YCbCr input converted as RGB                      killed (random_1)
m58         third RGB component with the offset subtracted    killed (random_1)
m59         multi-column flag inverted                        killed (unit/rc)
m60         QP table clamp at ``>=`` the maximum              proved equivalent
m61         wrong set freed at frame end                      killed (frames_new_set)
m62         history hit without a valid candidate             killed (unit/loop)
==========  ================================================  ==================

m50 and m60 turn a ``>`` into ``>=`` in a select between the two values
compared. The two compares differ only when the values are equal, where both
arms give the same result, so no test can catch them. m12 turns a ``<`` into
``<=`` in the saturation of the rate controller, where the equal value
saturates to itself. ``equiv.sh`` with ``METHOD=induct`` proves all three with
yosys's ``equiv_simple`` and ``equiv_induct`` on the flattened module, in one
process. With eqy the same proofs split into 5,501 (m12) and 10,288 (m50)
partitions, each proved in its own process, and m12 and m50 ran past their
30-minute limit in ``make mutants``. The induction path proved m50 (43,534
matched nets) in under 7 minutes, m12 in 3 minutes and m60 in 21 s on the
loaded machine.

m51 survives its test. It changes only the packer's output words at and past
``ec_smux_count``. The mux merges only the counted words, and the words it
spills past its write pointer are written again before they are read, so m51
is equivalent at the port contract in the same way as the waived m21. The
proof wrapper ``udc_ec_packer_sent.sv`` holds both packer widths of the coder
and clears the words past each count. eqy cannot prove it, because the
packer's output register has no match and starts from a free value, which
fails the first cycle. ``equiv.sh`` with ``BLACKLIST`` therefore runs yosys's
``equiv_induct`` on the wrapper, which assumes the matched nets equal in the
cycles before the one it proves, and that proof passes. The same flow reports
six unproven nets for m52, which does change the stream. The proof covers the
packer only, and the claim about the mux is from reading its source.

The split of the rate controller into ``udc_rc_pkg``, ``udc_rc_set`` and
``udc_rc`` is proved by ``equiv_rc_split.sh``, which takes the sources of the
commit before the split as gold and the current ones as gate. After a flatten
the moved set registers keep their names (``set_q`` and ``derived_q``), so
``equiv_make`` matches them without match lines, and ``equiv_induct`` proves
all 6,643 matched nets. With the fault of m22 applied to the gate, the same
flow leaves 124 nets unproven. eqy on the flattened designs found about two
hundred partitions not equivalent, among them those of ``derived_q``, and
explicit matches to the instance's names (``u_set.set_q``) are refused as
conflicting with the same nets' names in ``udc_rc``. We did not find the cause
of the eqy result.

Formal proofs
-------------

``make formal`` runs SymbiYosys on three harnesses in ``dv/formal``, one around
the rate controller and two around the substream multiplexer. Each harness
drives its unit on one fixed set that passes validation and checks the unit
against values it computes from the specification. All use one set,
a single column of 16 x 8 pixels in 4:4:4 RGB at 8 bpc and 8 bpp with ICH and
BP off and the register reset values elsewhere. Its derived values come from
the model's derivation (``G = 6``, ``B = 128``, ``rq = 21``, ``rr = 2``,
``Ns = 48``, ``SB = 1,024``, ``QPmax = 14``, ``maxSe = 35``, ``X = 150``,
``M = 13``, ``J = 2``, ``K = 8``).

Yosys reads the harnesses through ``read_slang``, which takes only a clocked
assertion of one expression. Every property therefore has two forms. The
one-expression form lives in the harness, and the concurrent form is in the
unit's bound checker, where Verilator runs it in every simulation.

Rate controller
~~~~~~~~~~~~~~~

The harness walks the groups of the slice in order, one slice to a frame, and
gives every request and every size the timing the request contract allows:

* no request until ``CfgSettleCycles`` after reset, none in the cycle after a
  slice's first request, and the size of group ``n - 3`` before the request of
  group ``n``;
* sizes in group order, each in or after the cycle of its QP;
* each size free between 15 bits (three padded units) and ``Smax(QP(n), n)``
  at the QP the design gave the group, with the flatness flag free.

It accumulates ``C(n)`` from the sizes and the design's stuffing and checks
it against ``R(n)``, ``E(n)`` and ``R(n - K)`` taken from the set's
constants:

========================  ======================================  ===================
Property                  Claim                                   Checker form
========================  ======================================  ===================
``fill_below_rate_p``     ``C(n) <= R(n) + J x rq``               ``cap_bound_a``
``fill_below_room_p``     ``C(n) <= E(n)``, so ``C(Ns - 1) <=     ``cap_bound_a``,
                          SB - X``                                ``slice_budget_a``
``fill_above_removal_p``  ``C(n) >= R(n - K)``                    ``removal_bound_a``
``stuff_exact_p``         ``C(n) = max(C(n - 1) + S(n),           ``stuff_exact_a``
                          R(n - K))``
``no_overflow_p``         ``rc_stat_overflow`` never set          ``no_overflow_a``
``qp_range_p``            ``QP(n) <= QPmax``                      ``qp_range_a``
========================  ======================================  ===================

These properties are proved without a bound by k-induction
(``udc_rc.sby``, tasks ``part1`` to ``part63``). The induction needs the
controller's queued state tied to the groups the harness has seen. The
harness keeps ``C(n)`` and the QP of the last eight groups, names each group
by its distance back from the next request, and computes ``R(n)``, ``E(n)``,
``R(n - K)`` and ``Smax`` of any of them from the set's constants. The
central claim is the guard bound. For every group ``n`` whose QP is out,

``max(C(n - 3) + Smax(n - 2) + Smax(n - 1) + Smax(n), R(n - 2 - K) +
Smax(n - 1) + Smax(n), R(n - 1 - K) + Smax(n), R(n - K)) <= cap(n)``,

with the terms before the slice's first group taken as zero. This is what the
guard checks when it picks a QP. When it falls back to ``QPmax`` the bound
follows from the bound of group ``n - 1``, because ``cap(n)`` grows by at least
``Smax`` at ``QPmax`` per group in this set (17 bits against ``rq = 21`` and a
step of ``E`` of 17). Together with the chain of every sized group the guard
bound gives ``C(n) <= cap(n)`` when the size of ``n`` arrives, whatever the
sizes and the stuffing of ``n - 2`` and ``n - 1``.

=====================  ===============================================  ======================
Invariant              Claim                                            Checker form
=====================  ===============================================  ======================
``counters_p``         the harness's positions, counters and group      none (harness only)
                       history agree, and nothing moves before the
                       set settles
``set_copy_p``         the formed values and the derived values hold    none (one set only)
                       the set from the second and third cycle on
``request_state_p``    the request side holds ``E(p - 1)``, the         none
                       margins of ``p - 2``, the rates and steps of
                       ``p - 2`` and ``p - 1``, the group count and
                       the lag countdown after the request of
                       ``p - 1``
``sequence_p``         the current rate sequence shows group ``p`` and  ``rate_position_a``
                       the lagged one group ``p - K``                   (group only)
``stage_p``,           stage 1 holds group ``p - 1`` with its bounds,   ``inv_stage_a`` (room
``stage_guard_p``      and its guard terms read ``C(p - 4)`` and        terms from the slice's
                       ``Smax(p - 3)``                                  fourth group on)
``issue_p``            the output QP and the ``Smax`` registers belong  ``inv_smax_a``
                       to the last group out and the one before it
``record_p``,          every record ring entry of a group with its QP   ``inv_record_a``,
``head_record_p``      out and no size, and the head record, hold       ``inv_head_record_a``
                       ``R(n) + J x rq``, ``E(n)``, ``R(n - K)`` and
                       their margins
``result_p``           the slack entries of the sized groups that       ``inv_result_a``
                       requests still read hold
                       ``R(n) + J x rq - C(n)`` and ``E(n) - C(n)``
``fill_state_p``       ``c_q`` is ``C(s - 1)`` and the harness's        ``inv_fill_a``
                       running sum agrees with it
``chain_p``            ``R(n - K) <= C(n) <= max(C(n - 1) + Smax(n),    ``inv_chain_a``
                       R(n - K))`` for the last five sized groups
``guard_p``            the guard bound above for the last three groups  ``inv_guard_a``
                       out, and ``QP(n) <= QPmax``
=====================  ===============================================  ======================

Each claim is a ``udc_formal_claim`` instance. The induction is split into 19
parts that run side by side, each asserting its own claims and assuming every
other claim one cycle late through a register. Each part then proves its
claims at step ``k`` from every claim at step ``k - 1``, which is the
induction of the whole set, so no part leans on a claim at the step it
proves. Together they are one k-induction of all the claims. Part 1 holds the
six properties, part 2 the harness, set and request-side claims, part 3 the
stage 1 and issue claims, parts 41 to 49 the records, results, head record
and ``c_q``, parts 51 to 55 the chain at distances 1 to 5 and parts 61 to 63
the guard bound at distances 1 to 3. The bounded tasks
``free`` (depth 16) and ``eager`` (depth 60) stay in ``udc_rc.sby`` for traces
from reset and run every claim as an assertion, but ``make formal`` no longer
runs them, because the induction covers every state they reach. With the
claims they were last run to depth 12 (free) and 30 (eager), and passed.

In simulation the bound checker forms ``R(n)``, ``R(n - K)`` and ``C(n)``
itself from the set and the ports, for every set, column count and chroma
format the tests use, and ``Smax`` from the QP and the group's components.
It takes ``E(n)`` from the room that stage 1 gave each group, because ``E(n)``
in general needs the whole floor derivation. ``line_budget_a`` and
``slice_budget_a`` check it at line and slice ends. For the same reason the
room terms of stage 1 are checked only from the slice's fourth group on,
where they no longer start from ``E(-1)``. The request-side registers and the
second set's copies are tied in the proof only. ``unit/rc`` (eight scenarios)
passes with every checker form, and so do ``noise_6bpp_permissive`` and
``busy_after_flat``.

Substream multiplexer
~~~~~~~~~~~~~~~~~~~~~

The harness plays the entropy coder. Each group puts 5 to ``maxSe`` bits
into every substream, its words go out up to four a cycle once complete, and
its lengths follow with or after its last completed word. A slice's padded
words go with its last group or one cycle after its lengths, and the next
slice starts after them. The slice end is free, because the unit counts no
groups, so slices shorter than the set's 48 groups are covered too. At most
two slices are between the coder and the output, which real slices of 48
groups or more always keep. Groups may come every cycle, which is faster than
the coder and only adds traces.

One word is marked, chosen freely at the start by substream, slice parity and
position. The unit moves words without looking at them, so a marked word that
always leaves at the right place stands for every word. A reference of the
request rule, run on the lengths, gives the substream and position of every
output word:

=====================  ================================================  ==================
Property               Claim                                             Checker form
=====================  ================================================  ==================
``word_order_p``       every output word is the one the request rule     ``mux_order_a``
                       names, or zero past its substream's last word
``slice_last_p``       the slice-last flag is on the rule's last word    ``mux_slice_end_a``
``all_words_out_p``    every word of every substream has left by the     ``slice_end_consumed_a``
                       slice-last flag
=====================  ================================================  ==================

Two more properties check the harness itself, ``reference_depth_p`` (its step
queue never fills) and ``mark_in_queue_p`` (a slice's last step is still
queued when its last lengths arrive). The checker form compares the planned
substream of every lane with the same reference, so in simulation it sees
whole slices of every set the tests use.

Request order
~~~~~~~~~~~~~

The multiplexer's regular steps are made ``M`` groups behind the coder, so
they start only once 14 groups are queued, which no bounded depth above
reaches. A third harness, ``udc_smux_order_formal.sv``, proves the order of
the planned words without a bound by k-induction (``udc_smux_order.sby``).
It drives the unit with
group lengths alone and replaces the balance FIFOs with a model whose outputs
are free in every cycle (``udc_smux_fifo_free.sv``), so the plan may wait for
words in any cycle and the proof covers every word timing. Which substream a
planned lane takes does not depend on the FIFOs, and the word data are left
to the bounded proofs above. The harness keeps these limits:

* lengths come at most once a cycle, each 5 to ``maxSe`` bits per substream;
* a slice has at least 32 groups, which every slice of the set (48 groups)
  has;
* the length queue and the step queue each hold at most 16 entries, half
  their depth. The design's limits are checked by ``len_queue_no_overflow_a``
  and ``step_queue_no_overflow_a`` in every simulation.

A reference of the request rule queues the steps of each group when its
lengths arrive, as the bound checker's reference does, and the planned lanes
are checked against it:

======================  ===============================================  ========================
Property                Claim                                            Checker form
======================  ===============================================  ========================
``plan_order_p``        every planned lane takes the substream the       ``mux_order_a``
                        request rule names for that word
``plan_slice_end_p``    the plan ends the slice exactly on the rule's    ``mux_slice_end_a``
                        last word
``mark_pending_p``      a slice's last lengths mark a step the unit has  ``order_mark_pending_a``
                        not queued yet
``reference_depth_p``   the reference never fills (harness check)        ``order_depth_a``
======================  ===============================================  ========================

The induction needs the unit's queued state tied to the reference. For every
group in the length queue the harness records the reference funnels before
it, the reference slot of its step and whether it starts a slice, and the
invariants below are proved with the properties. The bound checker keeps
the same records, so each invariant also runs in every simulation, where
``unit/smux`` (twelve scenarios) and every case of ``make test`` pass with
them:

=========================  ==============================================  ==========================
Invariant                  Claim                                           Checker form
=========================  ==============================================  ==========================
``group_count_p``          the harness has seen as many groups as the      ``order_group_count_a``
                           length queue has taken
``group_range_p``          queued lengths and funnels are in range, and    ``order_group_range_a``
                           each group's reference slot lies between the
                           unit's next step and the reference's end
``group_chain_p``          each queued group follows from the one before   ``order_group_chain_a``
                           by the request rule
``group_newest_p``         the newest group leaves the reference where     ``order_group_newest_a``
                           the next lengths start
``group_step_p``,          the reference holds the step of every busy      ``order_group_step_a``,
``group_init_p``           group and the initial step of every queued      ``order_group_init_a``
                           slice, marked last exactly when no busy group
                           comes before the slice's last one
``slice_ends_p``           the length queue holds at most one slice end,   ``order_engine_state_a``
                           where the harness's slice count puts it         (the count of slice ends)
``engine_state_p``         the initial flag, the held step and the queue   ``order_engine_state_a``
                           fill agree (outside a slice's tail at least
                           ``M`` groups are queued once the initial step
                           is made)
``engine_funnel_p``        the engine's funnels are the reference's, less  ``order_engine_funnel_a``
                           ``maxSe``
``engine_tail_p``          in a slice's tail, a held step or a busy group  ``order_engine_tail_a``
                           comes before the slice's last group
``engine_hold_p``          the held step is the reference's next step      ``order_engine_hold_a``
``step_queue_p``,          the step queue, its two head registers and      ``order_step_queue_a``,
``step_head_p``,           its array hold the reference's steps, the head  ``order_step_head_a``,
``step_next_p``,           less the words already planned, none of them    ``order_step_next_a``,
``step_entry_p``,          empty                                           ``order_step_entry_a``,
``step_busy_p``                                                            ``order_step_busy_a``
``set_copy_p``             the per-set copies hold the set                 ``order_set_copy_a``
``fresh_state_p``          the first cycle after reset starts empty        ``order_fresh_state_a``
=========================  ==============================================  ==========================

Engines and depths
~~~~~~~~~~~~~~~~~~

The request-order proof and the parts of the occupancy proof are k-induction
with ``smtbmc bitwuzla`` at depth 2. The assertions are sampled at the clock,
so this is a base case of two cycles from reset and one induction step from
any state in which every claim holds, and the proofs have no bound. The
multiplexer's proofs are bounded model checking with ``smtbmc bitwuzla`` from
reset, so they hold for every input sequence up to their depth. That harness
runs twice, once with the timing free and once with every word and length at
its first legal cycle (``Eager``), which reaches further for the same depth.
``dv/formal/run.sh`` prints one line per assertion of each proof with its
engine, depth and runtime, and fails on a failed, undecided or timed-out proof
or a missing tool. It runs half as many proofs at a time as the machine has
cores, and one on a machine of up to three cores (``FORMAL_JOBS`` overrides
this).

=============  ======  =====  =========  ===============================================
Harness        Timing  Depth  Runtime    Reach
=============  ======  =====  =========  ===============================================
mux request    free    k 2    37 min     unbounded: every initial and regular step and
order                                    every slice end of slices of 32 groups or
                                         more, with both queues at most 16 deep
rate control   free    k 2    24 min     unbounded: every group of every slice under
occupancy                                every request and size timing, 19 parts
multiplexer    free    12     44 s       slices of up to about three groups, from
                                         their first word to their last, every step
                                         made at the slice's tail
multiplexer    eager   16     22 min     slices of up to about five groups, and
                                         slices back to back
=============  ======  =====  =========  ===============================================

The multiplexer rows are from one ``make formal`` on a heavily loaded shared
machine with two proofs at a time, where the eager run spent 10 of its 22
minutes on its last step. In a ``.ci/run`` on an eight-core machine the two
multiplexer runs took 28 s and 966 s. Each proof fails after
``FORMAL_TIMEOUT`` seconds, 5,400 by default because the request-order proof
took 2,197 s in its first run and 3,333 s in a ``.ci/run`` at a load average
near 20, and ``.ci/run`` raises it to 6,000 on a machine with fewer than
eight cores.

The request-order row is from one run on the loaded shared machine, beside
two other proofs, with 20.7 CPU-minutes of its 37 minutes spent by the
solver. Earlier versions of that harness, with the queues limited only by
their depth, had not returned after 30 minutes with bitwuzla, 15 with yices
and 5 with boolector, and abc pdr on the final harness reached frame 19 in
14 minutes without a result.

The occupancy parts were run outside ``make formal``, up to twelve side by
side, on the shared machine at a load average between 20 and 37, where a
solver got about a tenth of a core. Their wall and CPU times (user and system
of ``sby`` and everything it starts) were:

=========================  =================  ==========  =======
Part                       Claims             Wall        CPU
=========================  =================  ==========  =======
1                          six properties     492 s       70 s
2                          harness, set,      196 s       30 s
                           request side
3                          stage 1, issue     728 s       103 s
41, 42, 43                 records            133-158 s   13-16 s
45, 46, 47                 results            296-422 s   41-67 s
48                         head record        181 s       20 s
49                         ``c_q``            301 s       42 s
51 to 55                   chain              313-778 s   23-69 s
61                         guard, distance 1  1,803 s     335 s
62                         guard, distance 2  1,879 s     383 s
63                         guard, distance 3  1,563 s     251 s
=========================  =================  ==========  =======

Together the parts take about 28 CPU-minutes, against about 13 for the two
bounded runs they replace, so ``make formal`` needs about 66 CPU-minutes where it needed 51.
The guard parts set the time, because each must show that the QP picked in
stage 1, or the fallback to ``QPmax``, keeps the bound. As one proof of all
claims the induction step had not returned after 25 minutes with bitwuzla and
18 with yices on the same machine, and with six coarser parts the records,
the chain and the guard ran 45 minutes each without a result.
All 19 parts through ``dv/formal/run.sh``, four at a time
(``FORMAL_JOBS=4``) on the same machine at a load average near 23, passed in
24 minutes of wall time and 31.5 CPU-minutes, the guard parts taking 16 to 23
minutes each and every other part under 7. ``make formal`` with all the parts
first ran in the ``.ci/run`` of 9e54df2, where it passed in 62.2 minutes of
wall time and 80.5 CPU-minutes on a loaded machine. In the ``.ci/run`` of
e7b922e, beside the other steps on eight cores, every proof passed in 5,200 s
of wall time and 73.6 CPU-minutes. The request-order proof took the whole
5,200 s, which is 200 s under the default ``FORMAL_TIMEOUT``, the eager
multiplexer run 4,680 s, the free run 40 s, the guard parts 1,481 to 3,060 s
and every other occupancy part 22 to 434 s.

We first tried k-induction of the six properties alone (free timing, depth
8). Its step failed at once on ``no_overflow_p`` from a state in which
``c_q``, the slack and record rings and the ``Smax`` registers disagreed with
the harness's ``C(n)``. The invariants above close it.

What the proofs do not cover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The occupancy proof covers one set, one slice to a frame and set 0 only,
  with the sizes and QPs free. Other sets, two sets in turn, several columns
  and subsampled chroma are checked by the bound checker in simulation only.
  The QP table and thresholds are the reset values and only the flatness
  flag is free, so which QP the guard picks under another table is not
  proved, only that the guard keeps the bound for every group size.
* The multiplexer's regular steps, made ``M`` groups behind the coder, need
  14 queued groups, which no BMC depth we can run reaches. The eager BMC
  needs about 21 cycles to show the first regular step's words at the output,
  and both smtbmc and abc bmc3 roughly double their time per step from depth
  12 (abc bmc3 took 90 s to depth 12).
* The request-order proof covers which substream every planned word comes
  from and where the slice ends, for slices of 32 groups or more and with
  both queues at most 16 deep. It cuts the balance FIFOs, so the words
  themselves, the zero fill and ``all_words_out_p`` through the regular steps
  are checked in simulation only. Queue depths beyond 16 are checked by the
  bound checker in simulation only.
* One set is proved. Other depths, formats, rates and column counts are
  checked in simulation only.

The faults below are deliberate test bugs, which we planted in copies of the
units, never in ``rtl/``:

* The ``Smax`` register of the group before a slice's first group left at the
  last group of the slice before (``smax_last_q`` in place of ``smax_last``).
  No request reads that value, so the fault does not change a QP, but
  ``inv_smax_a`` failed in all eight scenarios of ``unit/rc``.

* Stuffing skipped when a group falls one bit short of ``R(n - K)``
  (``stuff_diff > 1`` in place of ``> 0``). The eager run, cut to depth 40,
  failed ``fill_above_removal_p`` and ``stuff_exact_p`` at step 37. Stuffing
  first becomes possible near group 26 of this set, so the free run cannot
  see it.
* A lane's zero select also blanking a substream's last word (``>=`` in place
  of ``>``). The free run failed ``word_order_p`` at step 8.
* A step rounding its word count up with ``W`` in place of ``W - 1``, which
  asks for one word too many whenever a substream's need is a whole number of
  words. In simulation ``mux_order_a`` failed in all nine scenarios of
  ``unit/smux`` that it then had.
* The fourth step of the step queue read from the third step's bank (the two
  banks swapped in the array path of ``sq_fourth``), which matters only when
  two steps are popped in one cycle with at least four queued. The nine
  earlier scenarios of ``unit/smux`` passed, because none of them reached that
  case, and so did ``mux_record_race``. ``mux_tail_pairs`` failed
  ``mux_order_a`` at cycle 984.
* The line store's write-back two cycles late, from two flops on
  ``pred_lbuf_wr_*`` in front of ``udc_lbuf`` in a scratch copy of
  ``udc_slice_core`` (``dv/run_tests.sh --rtl`` on the copy). The line store's
  checker asserts that every write-back is of the oldest group in flight
  (``write_back_order_a``), that it comes at the loop exit, 7 cycles after the
  group reaches the line store (``write_back_exit_a``), and that it comes no
  later than ``L - 8`` cycles after the issue (``write_back_deadline_a``). At
  ``L = 16`` the loop exit falls on the deadline, and
  ``write_back_at_deadline_c`` held for all 288 groups of ``latency_l16``.
  ``latency_l16`` and ``chroma422_l16`` failed ``write_back_deadline_a`` on
  the first group, and ``latency_l1024``, ``chroma_420``, ``line_store_spill``
  and ``reset_mid_traffic`` failed ``write_back_exit_a``. ``latency_l16``
  also failed the existing ``window_words_a``. The bytes of
  ``chroma422_l16`` still equalled the model's and no other assertion failed
  there, so before these assertions that case passed with the fault.

Coverage
--------

``make test`` builds the harness and the unit benches once, with the bound
checkers and with Verilator's line and branch coverage and its user cover
points, and runs every case and every unit scenario once. Each model writes
its counters when it is finalized, and a run of every test leaves a stamp
with the key of the tree (its path, commit, the contents of ``rtl/``, ``dv/``
and the Makefile, and the seed). ``make coverage`` (``dv/run_coverage.sh``)
merges these counter files with ``verilator_coverage`` and sums its output
per design file. Data under another key, or a count of files that differs from
the stamp, is stale. In CI (``COVERAGE_FROM_TEST=1``) missing or stale data
fails the step. A ``make coverage`` on its own runs the tests itself when no
fresh data is there. ``COVERAGE=0`` gives a plain build in folders of its own
(``tb-plain``, ``unit-plain``).

* Every file of ``rtl/`` with code is counted. The checkers in ``rtl/chk``, the
  benches and the harness are not (``dv/cov/udc_cov.vlt``), and the summary
  reads only design files outside ``rtl/chk``. ``coverage_off`` removes the
  checkers' lines and branches but not their ``cover property`` points, some
  of which share a name with a point of the test plan (``mode_map_c``), so the
  summary counts cover points outside ``rtl/chk`` only.
* A line is covered when its line record in ``verilator_coverage``'s output has
  a count above zero. A branch is one arm of an ``if``, ``case`` or ``?:`` at
  one source position, summed over every instance and bench.
* The counters run from the model's first evaluation, so the reset phase and
  the random initial state are counted as well.
* The run fails when lines or branches are under 90%, when a cover point of
  ``dv/cov/cover_points.txt`` is never hit, when a test fails, or when an
  exclusion no longer matches the text of its line.

The coverage build of the harness with the checkers holds 166 generated C++
files (224 MB), against 89 files (137 MB) for the plain build with the
checkers. Compiling it takes about 840 s of CPU against about 520 s, sampled
from single files at the build's own options, and Verilator takes 92 s of CPU
to generate it. A separate coverage run would repeat every simulation and the
unit bench builds (560 s of CPU for the five benches), so one instrumented run
serves both targets. Over every scenario of three unit benches, the coverage
build took 1.14 to 1.29 times the CPU of the plain one (rate controller 1.19 s
against 0.92 s, multiplexer 1.21 s against 0.95 s, BP 0.67 s against 0.59 s,
the plain side being the mutant select build with no mutant selected). At
the top level it took 35 s against 26 s for ``cfg_derive_sweep`` and 7 s to
15 s against 3 s to 7 s for three short cases, where writing the counters at
the end of a run is a large part.

Exclusions
~~~~~~~~~~

``dv/cov/exclusions.txt`` removes only points that no legal input can reach,
each with its reason:

======================  ===========================  ==================================
File                    Point                        Reason
======================  ===========================  ==================================
``udc_ife.sv``          default arm of the state     the two-bit state names all four
                        case                         values
``udc_rate_seq.sv``     then arm of the next group   ``G = 1`` needs a slice width
                                                     under 4, which fails code 1
``udc_ec_packer.sv``    else arm of the word loop    a constant guard, every packer
                        guard                        window is at least 80 bits with
                                                     four words
======================  ===========================  ==================================

Results
~~~~~~~

The table gives the figures of ``make coverage`` after ``make test`` in the
two-core ``.ci/run`` of 8ec9b6d, whose RTL and tests are this release's, with
the 3 exclusions applied: 4,113 of 4,117 lines (99.9%) and 1,184 of 1,186
branches (99.8%). The 4 lines and 2 branches missed are early ``return``
statements of ``window_start`` and ``pick_pop`` in ``udc_lbuf.sv``. We take
them for the way Verilator 5.052 counts a function with more than one exit
(see `Points not reached`_), as with the rate controller's ``head_min4``
before, because the ``if`` in ``window_start`` is counted 115 million times
and its ``return`` never. This was not checked further, and the two functions
were not rewritten with one exit. The structural tops (``udc_ich.sv`` among
them) have no points. Of the packages only ``udc_ich_pkg.sv`` is counted (76
lines and 8 branches). Verilator 5.052 wrote no point for the functions of
``udc_pkg.sv``, ``udc_rc_pkg.sv``, ``udc_ram_pkg.sv`` and
``udc_pred_bp_pkg.sv`` (a two-arm function in a package gave none in a small
test, and the BP package got none in a coverage build of ``random_bp_1``), and
we have not found why those of ``udc_ich_pkg.sv`` do get points. The uncounted
functions are exercised by the tests of the units that call them.

=========================  ==================  ==================
File                       Lines               Branches
=========================  ==================  ==================
``udc_cfg.sv``             42/42 (100.0%)      24/24 (100.0%)
``udc_cfg_derive.sv``      312/312 (100.0%)    76/76 (100.0%)
``udc_cfg_regs.sv``        211/211 (100.0%)    18/18 (100.0%)
``udc_ec.sv``              167/167 (100.0%)    44/44 (100.0%)
``udc_ec_packer.sv``       84/84 (100.0%)      23/23 (100.0%)
``udc_ich_match.sv``       107/107 (100.0%)    56/56 (100.0%)
``udc_ich_pkg.sv``         76/76 (100.0%)      8/8 (100.0%)
``udc_ich_select.sv``      49/49 (100.0%)      12/12 (100.0%)
``udc_ich_store.sv``       75/75 (100.0%)      26/26 (100.0%)
``udc_ich_window.sv``      21/21 (100.0%)      12/12 (100.0%)
``udc_ife.sv``             70/70 (100.0%)      38/38 (100.0%)
``udc_ife_csc.sv``         44/44 (100.0%)      12/12 (100.0%)
``udc_ife_deal.sv``        162/162 (100.0%)    62/62 (100.0%)
``udc_lbuf.sv``            137/141 (97.2%)     42/44 (95.5%)
``udc_lbuf_lane.sv``       141/141 (100.0%)    50/50 (100.0%)
``udc_pkt.sv``             240/240 (100.0%)    64/64 (100.0%)
``udc_pred_bp_decide.sv``  141/141 (100.0%)    34/34 (100.0%)
``udc_pred_bp_search.sv``  128/128 (100.0%)    30/30 (100.0%)
``udc_pred_front.sv``      213/213 (100.0%)    34/34 (100.0%)
``udc_pred_loop.sv``       239/239 (100.0%)    56/56 (100.0%)
``udc_ram_1r1w.sv``        6/6 (100.0%)        4/4 (100.0%)
``udc_ram_sp.sv``          6/6 (100.0%)        4/4 (100.0%)
``udc_rate_seq.sv``        42/42 (100.0%)      11/11 (100.0%)
``udc_rbuf.sv``            90/90 (100.0%)      22/22 (100.0%)
``udc_rbuf_sched.sv``      206/206 (100.0%)    68/68 (100.0%)
``udc_rbuf_store.sv``      258/258 (100.0%)    72/72 (100.0%)
``udc_rc.sv``              236/236 (100.0%)    110/110 (100.0%)
``udc_rc_set.sv``          127/127 (100.0%)    22/22 (100.0%)
``udc_rst_sync.sv``        10/10 (100.0%)      4/4 (100.0%)
``udc_slice_core.sv``      19/19 (100.0%)      8/8 (100.0%)
``udc_smux.sv``            232/232 (100.0%)    72/72 (100.0%)
``udc_smux_fifo.sv``       96/96 (100.0%)      32/32 (100.0%)
``udc_stat.sv``            113/113 (100.0%)    30/30 (100.0%)
``udc_top.sv``             13/13 (100.0%)      4/4 (100.0%)
Total                      4113/4117 (99.9%)   1184/1186 (99.8%)
=========================  ==================  ==================

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in
``dv/tb/udc_tb_cover.sv``, bound to ``udc_top`` and read from the merged
counter file. Each is written out on its own because the counter file merges
the points of a generate loop into one.

The hits are the cycles in which a point held, summed over every run that
``make coverage`` merged in the ``.ci/run`` of e7b922e:

============================================  ======  ===========
Group                                         Points  Fewest hits
============================================  ======  ===========
corner cases of the test plan                 13      47
modes (MAP, BP, BP repeat, midpoint, ICH)     5       1,356
status codes 0 to 9                           10      18
formats by depth, and ICH with BP             13      2
sticky events other than OVERFLOW             5       9
============================================  ======  ===========

The corner cases are the first group of a slice in every column, in the first
slice row and in a later one, ``F(n)`` at 90% of ``cap(n) - R(n - K)`` after a
flat group of the same slice, a 4:2:0 group on a line that carries both chroma
components, a pending register write and a commit while an active set is in
use, and a stalled last beat of an output packet.

OVERFLOW is not a cover point, because the rate control keeps the virtual
buffer from overflowing, and codes 10 and 11 are never raised.

Points not reached
~~~~~~~~~~~~~~~~~~

Three cases were added for coverage. ``cov_framing_first_beat`` breaks a frame
on its first beat, which no other case did. ``cov_420_one_column_odd`` codes
4:2:0 of odd height in one column, so the top level reaches the room of an odd
last slice row, which only the rate-controller bench reached before.
It also reaches the kept window byte of the rate buffer whose source lies past
the window's end, which no other test did. ``cov_narrow_slices_stall`` runs
16-pixel slices under a link that takes half the beats. It was written for the
record write of the rate buffer store and does not reach it.

The unit scenario ``mux_record_race`` reaches that write. A slice record is
written in the cycle in which the fetch finishes the slice one ahead of it
once, and two ahead of it three times, so ``make coverage`` counts every line
and branch of ``udc_rbuf_store.sv``.

Verilator 5.052 never counts an ``if`` arm of a function that ends in
``return``, even when the arm is taken. A four-way minimum of that form took
each arm 20 times in a small test, and only the fall-through arm counted.
The rate controller's four-way minimum of the guard limits was written with
one result variable and a single ``return`` for this reason, and a coverage
run of ``unit/rc`` counted all four arms. The guard now compares each size
with each limit directly and has no such function.

Gate-level simulation
---------------------

``make gates`` runs the netlist that ``make synth TOP=udc_top`` writes to
``build/syn/udc_top/udc_top.v`` in Icarus Verilog. It reads whichever
netlist is there and fails if there is none, so it must follow a synthesis
run. It is not part of CI, because the top synthesis alone takes 40 to 75
minutes.

The netlist keeps ``udc_slice_core`` as one module that is instantiated four
times and flattens the rest. Its cells are simulated at zero delay with the
platform's RVT Verilog models and ``empty.v``. The script copies those
models to ``build/gates/cells`` without their specify blocks, which Icarus
ignores without ``-gspecify``, and without the gates that only feed the
timing checks. Every cell's function and UDPs stay unchanged. Dropping the
gates halved the run time of a unit netlist.

The platform has only placeholder Verilog for the RAM macros. The netlist
instantiates each macro under its platform name (``fakeram7_128x64``,
``fakeregfile_128x64``) with its pins connected by name, so the script binds
every instance to ``udc_gates_sram`` or ``udc_gates_regfile`` in
``dv/gates``, with the depth and width taken from the name. A macro without
a model fails the run. The models behave as the RAM wrappers assume:

* a read returns the old word, also in a cycle that writes the address;
* the read data holds while the macro is not enabled;
* the register file applies its write mask;
* an unknown enable or address makes the read data unknown, and every word
  unknown where a write may happen.

``udc_gates_stim`` is linked with the model and writes the stimulus and the
expected output beats. The register values are packed with the register
header, so they do not depend on the RTL. The frame is 128 x 8 pixels of
8-bit RGB in four slice columns of 32, at 12 bpp with ICH and BP on, and is
generated by the program. Its columns hold a gradient, noise, a repeating
pattern and a flat colour, and the model codes them in 175 MAP, 1 BP, 93
midpoint and 83 ICH groups.

The testbench ``udc_gates_tb`` starts the netlist from X with no initial
values and holds reset for 8 cycles. The inputs that the interface leaves
free take two-state values drawn afresh in every cycle from a fixed seed
(``$random``): ``s_axis_tdata``, ``s_axis_tuser`` and ``s_axis_tlast``
while ``s_axis_tvalid`` is low, ``pwrite``, ``paddr``, ``pwdata``,
``pstrb`` and ``pprot`` while ``psel`` is low, and ``pwdata`` in a read. A
beat or control output that depended on them would differ from the model's,
or raise ``irq``. They are not driven X, because the four-state simulation
of the netlist makes an X where synthesis splits a compare into halves that
meet again. The front end's ``tlast_error = frame_beat && (s_axis_tlast !=
line_last)`` is mapped into an OA211 and an OA21 cell that each take one
half of the compare, one with ``s_axis_tlast`` and one with its inverse,
with a term that holds while no frame beat is taken ORed into each, and an
OAI21 cell ORs the two before the D input of ``framing_q`` (read from the
netlist named below). While ``s_axis_tvalid`` is low that OR is 1 for either
value of ``s_axis_tlast``, but X for an X, and the register's enable then
holds the X. The testbench then:

* checks ``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tlast``,
  ``m_axis_tuser``, ``pready``, ``pslverr`` and ``irq`` in every cycle from
  the release of reset to the end, and fails on X or Z;
* reads ``ID``, enables the framing, underflow, overflow and configuration
  error interrupts and fails if ``irq`` rises;
* programs the set, commits it, polls ``STATUS`` until the set is valid and
  compares the nine derived registers with the model;
* sends the frame at full rate into a sink that is always ready and compares
  every output beat with the model (the bytes within ``tkeep``, ``tkeep``,
  ``tlast`` and ``tuser``).

The netlist of 1cb8b30's RTL (``make synth`` of the top on 60d1afc,
985,623 cells, +397.4 ps) passes. The slice core is mapped once and
instantiated four times, so Icarus reads 37 macro instantiations. Icarus
compiled it in 97 s with a peak of 8.8 GB, and the 940 cycles ran in 371 s
with 3.7 GB on the eight-core machine, beside a second run of the same
size. Every one of the 200 beats matched and no control output was X or Z.
The same netlist with the free inputs driven X fails: ``irq`` is X from
cycle 12, four cycles after the release of reset, to the end.

``rtl_run.sh`` (below) with the same testbench passes on 1cb8b30's RTL. On
a copy of that RTL whose front end counts a beat after the frame without
``tuser`` as an error whether or not it is valid (``extra_error`` without
``accept``, a deliberate test bug, not in the tree), it fails: ``irq``
rises at cycle 772, eight cycles after the last input beat was taken, from
a drawn ``s_axis_tuser`` of 0 while ``s_axis_tvalid`` was low. The
testbench's compare also fails on one changed expected byte and on a stub
netlist whose ``pslverr`` comes from a flop without reset; those two runs
were made while the free inputs were driven X, and the compare has not
changed since.

Unknown values at gate level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/gates/rtl_run.sh`` runs the same testbench, stimulus and macro models on
the RTL from X. Yosys writes the elaborated RTL as plain Verilog for Icarus,
with every enable as a mux and the small memories as flops. Each unit named in
``GATES_UNITS`` is replaced by the netlist that ``make synth TOP=<unit>``
left, which shows whose gates make an unknown value. The runs below were
made with the free inputs driven X:

=================================================  ==============================
Run                                                Result
=================================================  ==============================
RTL alone, muxes that merge equal inputs           PASS, 200 of 200 beats
RTL alone, every mux as AND-OR (by hand)           PASS, 200 of 200 beats
netlists of ``udc_ich`` (flat) or of its four      PASS
parts
netlists of ``udc_lbuf``, ``udc_pred_front``,      PASS
``udc_pred_loop`` and ``udc_pred_bp``
netlists of ``udc_ife``, ``udc_rc``, ``udc_rbuf``  PASS
netlist of ``udc_pred`` (front, BP and loop        FAIL, 8 of 200 beats, ``irq``
flattened together)                                X from cycle 534
=================================================  ==============================

In the failing run the first control value to turn unknown is the BP
decision (``bp_front_dec.use_bp``) of core 0 at cycle 525, 17 cycles after
the first input beat. It comes from the MAP cost estimate of component 2
(``map_largest_q4``, then ``map_bits_q5``) of the first groups of the first
line after reset. On a first line the estimate takes the left neighbour, but
the compares that choose the predictor also read the line above
(``window_q3``). That window comes from line store queue words that nothing
has written since reset. In the RTL ``first_line_q1`` forces the choice, so
the value read never matters, and the runs from all zeros, all ones and a
random state agree. In the flattened netlist the mapped logic of that choice
does not mask the unknown window (the gates themselves were not traced). The
unknown decision then reaches the front end's
left select, the loop's residuals and lengths, the rate controller, the
entropy coder's lengths and the status outputs.

The unknown value is held in ``queue_q`` of each line store lane
(``udc_lbuf_lane``), the queue of above-line words that the window is picked
from. A slice's first line fetches nothing, so after reset its window reads
entries that no fetch has written. The queue is now reset. With that reset the
run with the ``udc_pred`` netlist passes (200 of 200 beats, no X in 940
cycles), and so does ``make gates`` on the top's netlist. No RTL test fails
without the reset, because Verilator simulates two states and the predictor
ignores the window on a first line, so the gate-level check is the test that
covers it. A copy of the RTL in which the BP estimate's ``b`` and ``corner``
take the left neighbour on a first line also removed the unknown value in the
``udc_pred`` run, and was not taken, because the reset at the source covers
every reader of the window.

The BP history (``hist_q``) is also read left of the line start for vectors
that are not allowed, and the largest differences of those vectors ride
along in the candidates (``cand_q3``) without a mask. That value is never
used either, and it did not reach a control output in these runs.

``rtl_run.sh`` and the history's own gate-level bench
(``dv/unit/ich/run_gates.sh``) run by hand, outside CI. One frame is run.
Backpressure, framing errors, resets under traffic, other formats and timing
(no SDF) are not simulated at gate level.

Sign-off
--------

Synthesis, layout and the gate-level check (see `Gate-level simulation`_)
run outside CI, and CI itself is timed on clean clones. The RTL of this
release is that of b85b847 with three changes, which the figures below name
where they matter:

* 31c3ef3 keeps the deal buffer's head frame geometry in a register of its
  own (``udc_ife``).
* 807912a moves the slice core's port registers, and the top's registers of
  the stop and the two sticky events, into the core's port unit
  (``udc_core_port``).
* 1cb8b30 moves the AND of the history candidate's valid and hit from
  ``udc_pred`` into the loop (``udc_pred_loop``).

Each figure below names the commit it was taken on. Where that commit is
earlier than 1cb8b30, the files of the unit concerned, and the packages it
imports, are the current ones, or a proof of equivalence is named, or the
figure is marked as taken before these changes.

CI runs
~~~~~~~

We aim at half an hour on an eight-core machine and 100 minutes on two cores
(``taskset -c 0,1 .ci/run`` on a clean clone with an empty home).
``.ci/run`` prints the wall time and the CPU time (user and system, from the
shell's ``times``) of every step, and ``make test`` prints the CPU time of
every run. Under eight cores the limits of single runs and proofs are raised.

The ``.ci/run`` of e8de395, with the current RTL and tests, passed in 32.5
minutes on a clean clone with an empty home on the eight-core machine beside
layouts (lint 210 s, elab 373 s, test 1,757 s with ``tall_picture`` the
longest at 926 s, coverage 17 s with 99.9% of lines, 99.8% of branches and
every cover point, mutants 1,086 s with 53 killed, 4 proved equivalent and 2
waived, formal 1,947 s), with 173 passed, 0 failed and the known failure. An
earlier ``.ci/run`` of 1cb8b30, the same RTL and tests, failed only because
``tall_picture`` passed its 1,500 s wall-clock limit while two syntheses and
three layouts loaded the machine. The runs below are of the RTL before the
changes named above.

The ``.ci/run`` of 8ec9b6d, whose RTL and tests are this release's, ran on a
clean clone with an empty home under ``taskset -c 0,1`` while layouts ran on
the other six cores, and passed in 69.4 minutes. The test step ran 173 cases
and unit scenarios with 0 failures, besides the known failure of
``random_formats_23``:

==========  ========  ===========  ==============================================
Step        Limit     Wall         Result
==========  ========  ===========  ==============================================
lint        40 min    4.7 min      PASS
elab        40 min    7.1 min      PASS
test        90 min    69.3 min     PASS, harness runs 64 CPU-minutes,
                                   ``tall_picture`` the longest at 13.5 min
coverage    20 min    7 s          PASS
mutants     110 min   29.4 min     PASS
formal      110 min   68.0 min     PASS
whole run             69.4 min
==========  ========  ===========  ==============================================

The limits in the table are those of an eight-core machine, and under eight
cores ``.ci/run`` raises the limits of single runs and proofs. On the idle
eight-core machine the ``.ci/run`` of d19a4d9, with the same RTL and tests,
passed in 17.3 minutes on a clean clone with an empty home (lint 118 s, elab
161 s, test 978 s with ``tall_picture`` the longest at 504 s, coverage 8 s,
mutants 456 s, formal 1,036 s), again with 173 passed, 0 failed and the
known failure. The ``.ci/run`` of 6ba5125, before the rate controller's set
change, had taken 14.6 minutes there. The ``.ci/run`` of 91e5343, whose RTL
and tests are this release's, passed in 23.4 minutes on a clean clone with an
empty home on the eight-core machine beside two layouts, with the same counts.

Proof times
~~~~~~~~~~~

The proofs of ``make formal`` took these times per task in the ``.ci/run`` of
63cf05b, on a loaded machine. Their reach is given under `Engines and
depths`_. In the two-core ``.ci/run`` of 8ec9b6d every proof passed again and
the step took 68.0 minutes.

=================================  ========================  ==========  ======  ===========
Proof                              Engine                    Depth       Result  Time
=================================  ========================  ==========  ======  ===========
occupancy, properties (part 1)     k-induction, bitwuzla     k = 2       PASS    62 s
occupancy, invariants (18 parts)   k-induction, bitwuzla     k = 2       PASS    12 to 87 s,
                                                                                 guard parts
                                                                                 334, 408
                                                                                 and 446 s
mux request order                  k-induction, bitwuzla     k = 2       PASS    1,258 s
mux words, eager timing            BMC, bitwuzla             16          PASS    1,130 s
mux words, free timing             BMC, bitwuzla             12          PASS    23 s
=================================  ========================  ==========  ======  ===========

Synthesis
~~~~~~~~~

``make synth TOP=<module>`` runs at the ASAP7 slow corner, 1,876 ps, with no
wire delay and 20% of the period as input and output delay at the module's
ports. The target for every unit, the slice core and the top is a slack of at
least 15% of the period (282 ps), so that placement and routing have room,
and the run fails below it. A unit or the slice core is flattened. The top
keeps ``udc_slice_core`` as one module, mapped once and instantiated four
times, and flattens the rest around it. No optimization crosses the core's
boundary, and OpenSTA times every path across it.

========================  ========  ==============
Module                       Cells  Slack (ps)
========================  ========  ==============
``udc_cfg``                 18,681  +719
``udc_ife``                 28,270  +398
``udc_lbuf``                15,977  +567
``udc_ich``                 65,077  +499
``udc_ich_match``           25,880  +542
``udc_ich_window``          20,182  +533
``udc_ich_select``           6,466  +850
``udc_ich_store``           14,073  +940
``udc_pred_front``          14,842  +625
``udc_pred_bp``             36,393  +497
``udc_pred_bp_search``      27,921  +509
``udc_pred_bp_decide``       9,077  +326
``udc_pred_loop``           20,953  +590
``udc_rc``                  26,530  +429
``udc_ec``                  11,280  +782
``udc_smux``                19,653  +780
``udc_rbuf``                30,801  +428
``udc_pkt``                 10,689  +1,033
``udc_stat``                12,905  +741
``udc_core_port``            6,547  +1,301
``udc_slice_core``         226,559  +407
``udc_top``                985,623  +397
========================  ========  ==============

The slice core and the top were synthesized on 1cb8b30, the three block
prediction rows on 9c7f481 and the ``udc_rc`` row on b85b847, whose RTL of
those units is the current one. The slice core and the top meet the margin
(see below).
The rows of ``udc_ich``, ``udc_ich_match`` and ``udc_ich_window`` are from
83a13bc and the ``udc_smux`` row from 649ef42, whose files for each unit are
this release's. The ``udc_ife`` row is from 31c3ef3, and the rows of ``udc_pred_loop`` and
``udc_core_port`` from 1cb8b30, each with the current RTL of the unit. The
rows of ``udc_cfg``, ``udc_pred_front``, ``udc_ec`` and ``udc_stat`` are
from their RTL before the previous release, whose only change to them since
is the shared package, and ``syn/equiv_unit.sh`` proves each of them
equivalent to b85b847's RTL, which they still have.
The ``udc_ich_store`` row is from its RTL before two changes, each proved
equivalent with yosys. The other rows are from the previous release's RTL of
the unit, which has not changed since. The history unit has four parts: the
match part compares the group with history entries 0 to 24, the window part
with entries 25 to 31 and the line above, the select part takes the lowest
index in bound at the group's QP, and the store keeps the entries and their
move-to-front.

Every signal between a slice core and the units outside it leaves a flop.
The core's port unit (``udc_core_port``) registers its group, its two sets
and their load strobe, and registers the stop and the two sticky events once
more on their way out, and the packetizer's take and the rate buffer's offer
count and 16 offered bytes leave from flops (see the slice core port table in the
microarchitecture note). The port registers copy both configuration sets,
1,436 bits per core before synthesis drops the fields no unit reads, and the
per-set load strobe costs about 3,350 cells per core, because the ASAP7 flops
have no enable.

Two signals across the core's boundary still pass more than one compare or
mux level before their first flop. The 16 offered bytes pass the take's byte
select, the column select and the header select in the packetizer (11 cells,
+1,033 ps in ``make synth TOP=udc_pkt``), and the take is decoded before it
selects among the rate buffer's values for every take from 0 to 8 (514 ps of
logic, +428 ps in ``make synth TOP=udc_rbuf``). A one-hot take and a
registered offer would remove them, at 5 more take wires per core and a
wider offer.

Flattened in the core, a unit's paths come out 100 to 450 ps slower than in
the unit's own run, and the flat run of the previous release missed the
margin (+214 ps, on the BP SAD sums). The paths of that run under 282 ps were
shortened in the RTL without moving any port's timing:

* BP search (``udc_pred_bp``): the differences for the next step are formed
  a cycle early from the next values of the group and the source history, so
  the SAD stage holds only the carry-save tree and the final add. The MAP
  stage registers its nine residuals and the estimate takes the largest
  through an OR of the sums (+302 to +504 ps alone).
* History (``udc_ich_match``, ``udc_ich_window``): the pixel, select and
  ``wide`` of the staged lookups are registered a cycle ahead, so the
  compares see a two-way mux with its select from a flop.
* Rate controller (``udc_rc``): each QP's size is compared with each of the
  four two-group limits directly, and the lowest fitting QP is picked
  locally, which relies on the midpoint rows falling as the QP rises
  (``smax_rows_a``).
* Mux (``udc_smux``): the step queue's head and next valid flags come from
  flops, run sizes and ends are thermometer codes, and the plan flags the
  pop of a slice-last word for the FIFOs (+650 to +780 ps alone).

These changes are covered by the unit and top-level tests, the mutants and
the bound checkers. ``syn/equiv_unit.sh`` proved the rate controller and the
history unit (through ``udc_ich``, because the ports between its parts
changed) equivalent to ae444cd. The rate controller's set registers changed
after that proof, which was not run again on them, so only the history
unit's proof covers the current RTL. The script did not decide
``udc_pred_bp`` against ae444cd directly (672 of 4,346 points open after
900 s). The sequential harness ``dv/formal/udc_pred_bp_equiv`` proves the
unit at ae444cd equal to the unit as one module before its split (6b9d930):
its ``prove`` task passed by k-induction at depth 2 with bitwuzla in 156 s,
and its ``cover`` task reached both covers (a QP with the last step, at step
5, and a BP decision, at step 11). ``syn/equiv_unit.sh 6b9d930 udc_pred_bp``
then proves 6b9d930 equal to the split unit of 3acba4c, whose RTL is this
release's (9,323 points, all proved by ``equiv_simple -seq 2``, in 29 s).
Both rely on registers without a reset starting equal on the two sides.
The script leaves the mux's valid flags unproven, which the
assertions ``step_queue_flags_a`` and ``last_pop_flag_a`` and the
request-order proof hold instead. Both equivalence checks run by hand,
outside CI. The rate controller's room head of the previous group
(``q1_head_room_1_q``, +272 ps in the previous flat run) was not changed.
The rate controller's later change to its set registers (formed values
from the slice core's port copy, derived values 2 cycles after the strobe)
moves a value a cycle earlier and is not an equivalence. It rests on the rate
controller's unit bench, the top-level tests, ``request_set_loaded_a`` and
the occupancy proofs, which read the new registers (``set_copy_p``).

On 9c7f481, before the port unit, the slice core's worst path was in the BP
decision part, from the MAP estimate register (``map_est_q4``) to the decision slots
(``slot_q``), at +455 ps. The core had +288 ps on 83a13bc, before the BP
split and the rate controller's change, with its worst path then in the rate
buffer's store. A run with every module mapped on its own (``SYN_UNITS=1``)
was worse on earlier RTL (+175 ps), because it loses the optimization across
the rate buffer's parts.

The top keeps 228,937 cells in the slice core, mapped once and counted four
times above, and meets the margin at +397.4 ps on 1cb8b30. Its worst path is
inside the input front end's deal buffer of column 2, from the read position
(``pos_q``) through the line end and the need for a new word to the read
pointer (``rd_ptr_q``), 1,444 ps in all. The previous worst path, +273.3 ps
on b85b847's RTL, started at the frame queue's head (``frame_head_q``),
which selected the frame's geometry per set before the read stage. The head
frame's geometry is now a register of its own (``head_geometry_q``), loaded
when a frame becomes the head, at its bind or at the pop of the frame ahead,
and the frame behind it waits in ``next_geometry_q``, so the read stage starts
at a flop. The configuration unit never writes a set while a frame holds it,
so a frame keeping the geometry it was bound with cannot be seen at the
ports. The regression reached a bind behind a frame in hand 567 times, a pop
with a second frame queued 566 times, and a pop in the cycle of a bind into
an otherwise empty queue once (``random_2``, after its reset), counted by
temporary probes that are not in the tree. A pop and a bind in one cycle with
two frames queued was never reached. The top's synthesis took 70 minutes and
1.7 GB in Yosys beside layouts and CI. The slice core on 1cb8b30, with its
port unit, has 226,559 cells and +406.5 ps, worst in the rate buffer's
schedule (``spare_view_q`` to a rate sequencer's ``next_group_q``).

``udc_pred`` at 1cb8b30, with the AND of the history candidate's valid and
hit moved into the loop, was proved equal to its b85b847 RTL by the steps of
``syn/equiv_unit.sh`` run by hand, with the loop's hit input left out of the
name match, because that name now carries the hit before the AND (112 s).
An equivalence check of the slice core with its port unit did not finish in
40 minutes, and none ran on the top. Both rest on the regression, which
passed on 1cb8b30's RTL.

Layout
~~~~~~

The top, about 986,000 cells, is far past what the flow can route on these
machines. A run of the whole top stopped in global routing with congestion
after 8.5 hours and 20 GB, so ``make pnr`` lays it out unit by unit. Its
units are listed in ``syn/pnr_units.txt``: the 19 modules below the top that
hold logic and are not inside another unit. The parents (``udc_top``,
``udc_slice_core``, ``udc_pred``, ``udc_pred_bp`` and ``udc_ich``) hold only
instances and wires. Before any layout, ``syn/pnr_all.py`` reads the design
with Yosys and fails if a parent holds any cell other than a unit or another
parent, or if a listed unit is not instantiated, so every cell of the design
lies in exactly one unit's layout. The wires between the units are not laid
out, and their paths are timed only in the top's synthesis (see
`Synthesis`_).

Plain ``make pnr`` lays out every unit, and ``make pnr UNITS="..."`` some of
them. Each unit is one run of ``make pnr TOP=<unit>``, at full size, from
``syn/config.mk`` and ``syn/udc.sdc``. The early steps (synthesis to global
route) of up to three units run at once, and a unit's detailed route starts
when the peak memory listed for it in ``syn/pnr_units.txt`` fits in 85% of
the memory that was available at the start. The largest waiting route goes
first. The run fails if any unit fails its check, leaves no summary or has
more than 40,000 cells, the size at which a unit must be split. At the end of
the flow
``syn/pnr_check.tcl`` reads the routed unit with its extracted parasitics.
It takes the worst path of every path group at each corner, and writes the
data paths' setup and hold slack apart from the reset's recovery and removal
slack, each with its endpoint. The unit fails unless every net is routed,
the router reports no DRC violation and none of these figures is negative
at the WC and BC corners. Each slack is judged before it is rounded to
0.1 ps for the summary, so that a figure just below zero cannot pass as
-0.0. A figure that cannot be read fails the unit too, except the recovery
and removal checks of a unit without ``rst_n`` (``udc_ich_window``), which
has no flop with an asynchronous reset.
At a unit's layout ``rst_n`` keeps its input delays and its release is timed
by the recovery and removal checks of the flops, because it comes from the
top's reset synchronizer and reaches every flop of the unit. Only the top's
``rst_n``, which reaches the synchronizer alone, is a false path, and
synthesis turns the recovery and removal checks off because its reset nets
are not yet buffered.

The figures rest on the platform's models, which are narrower than a full
sign-off's. The RAM macros have one timing model, at the typical corner
(0.7 V, 25 C), and the same model is read at WC and BC, so their
clock-to-output, setup and hold times do not move with the corner. The
parasitics come from one extraction corner, used at both. The SDC gives
every port a minimum and a maximum delay but no driving cell, input
transition or output load. The test for unrouted nets is the flow's own (a
net with no wire at all), and no connectivity or LVS check runs.

The placer's target density is the cells' evenly spread density plus 0.10
(``PLACE_DENSITY_LB_ADDON``), in place of the platform's fixed 0.60, and the
macro halo is 5 um on the side edges, where every signal pin of a RAM macro
sits, and 2 um on the others. At the fixed density the cells of a unit at
30% core utilization filled only part of the core, and the router left
end-of-line violations on M2 there.

Every unit is placed at 30% core utilization but the slice core's port
registers (``udc_core_port``), which have 3,174 port bits for about 6,500
cells. At 30% their die edge is 245 um, and the pin placer needs 305 um at
its two-track spacing, so they are placed at 15%.

Hold repair may add buffers up to 45% of a unit's cells, in place of the
resizer's 20%. A unit's minimum input delay is taken from the ideal clock edge
while its flops sit about 200 ps down the clock tree, so every input bit that
goes straight into a flop is a hold path at the unit's layout. The loop has
1,014 such endpoints and needs more buffers than 20% of its cells. In
the slice core the launching flops share the tree, so these buffers are an
artefact of the unit's constraints, and a constraint that models the launching
clock's latency would remove them. The rate controller's first run, before its
RTL changed, also stopped on that limit, needing more than 6,000 buffers for
its 1,515 raw set bits. That raw copy of the sets is gone, and the controller
reads the slice core's port copy. The limit acts only when it is reached, and
``udc_core_port`` reaches it (see below). In
the layouts of the table below three units took hold buffers past 20% of their
cells before the repair: the loop 7,303 (33%), ``udc_ich_match`` 7,199 (25%)
and ``udc_pkt`` 2,793 (22%). Every other unit took at most 15% (the most,
3,730 in ``udc_rbuf``, 12%, and 3,214 in ``udc_smux``, 15%).

Hold repair aims 20 ps past zero (``HOLD_SLACK_MARGIN``), because it runs on
global-route parasitics and the extracted parasitics of the detailed route
can come out a few picoseconds worse. At a margin of 0 the line store failed
hold at BC by 4.5 ps at a RAM macro's write data (``wd_in``).

The rows below come from runs on the eight-core machine, beside CI and the
top's synthesis, and plain ``make pnr`` has not been run as one command on
the last commit. Seven units (``udc_rbuf``, ``udc_ich_match``,
``udc_pred_bp_search``, ``udc_rc``, ``udc_cfg``, ``udc_smux`` and
``udc_lbuf``) were laid out by ``syn/pnr_all.py`` on c4b48a7 with its parent
check skipped, because the parents still held logic there. Their files and
packages are unchanged since, and their figures equal those of the previous
layouts of the same RTL. ``udc_ife``, the loop, ``udc_ich_window``,
``udc_ich_store``, ``udc_pred_front`` and ``udc_stat`` were laid out by
``make pnr UNITS="..."`` on 1cb8b30, whose parent check passed. ``udc_rst_sync`` was
laid out by ``make pnr TOP=udc_rst_sync`` on d0c61ce. The config of these
commits differs from the current one only in the core utilization of
``udc_core_port``, which was laid out alone on e8de395. The rows marked (a)
were not laid out again after these changes: they are the layouts of
e958d81's config, whose files of the unit are unchanged since, and their
runs on 1cb8b30 had not finished. (b) marks the failing unit. Block
prediction is laid out as its two parts, because the whole unit had 40,503
cells after placement. Cells are counted at the end of the flow, with
buffers and without fill and tap cells. Slack is in picoseconds, and the
recovery and removal columns give the lower figure of the two corners.

======================  ======  ==========  =====  ===  ========  =======  ========  =======  ========  =======  ======
Module                  Cells   Core area   Util.  DRC  WC setup  WC hold  BC setup  BC hold  Recovery  Removal  Result
======================  ======  ==========  =====  ===  ========  =======  ========  =======  ========  =======  ======
``udc_rst_sync``        18      4 um2       52.1%  0    +1,300.6  +86.3    +1,407.7  +39.2    +1,521.7  +34.9    PASS
``udc_cfg``             24,219  8,992 um2   34.7%  0    +256.1    +65.5    +1,067.4  +31.4    +999.2    +69.7    PASS
``udc_ife``             36,385  34,157 um2  32.0%  0    +75.5     +82.0    +685.9    +37.1    +870.7    +106.2   PASS
``udc_pkt``             15,469  4,502 um2   37.7%  0    +603.7    +47.6    +1,102.7  +37.3    +1,050.0  +37.0    PASS (a)
``udc_stat``            16,677  6,148 um2   34.5%  0    +431.4    +59.9    +1,185.5  +33.0    +1,016.4  +63.3    PASS
``udc_core_port``                           15%                                                                  FAIL (b)
``udc_lbuf``            19,198  13,871 um2  31.8%  0    +332.8    +68.3    +993.0    +15.7    +866.4    +97.8    PASS
``udc_ich_match``       35,916  10,783 um2  36.8%  0    +215.8    +81.6    +896.1    +33.1    +1,215.3  +108.3   PASS
``udc_ich_window``      21,192  7,667 um2   30.7%  0    +234.7    +51.4    +900.1    +53.1    none      none     PASS
``udc_ich_select``      7,790   2,452 um2   34.6%  0    +334.5    +45.6    +948.6    +49.2    +1,510.0  +24.1    PASS (a)
``udc_ich_store``       14,783  6,929 um2   31.7%  0    +437.6    +61.0    +1,129.0  +47.4    +1,362.3  +58.7    PASS
``udc_pred_front``      16,609  6,974 um2   33.1%  0    +466.1    +60.3    +993.2    +37.6    +1,339.3  +54.7    PASS
``udc_pred_bp_search``  26,528  12,689 um2  30.5%  0    +220.5    +94.6    +958.9    +44.9    +1,428.4  +78.5    PASS
``udc_pred_bp_decide``  9,981   3,910 um2   31.2%  0    +269.4    +47.6    +948.0    +48.6    +1,496.3  +50.5    PASS (a)
``udc_pred_loop``       29,416  9,942 um2   37.3%  0    +230.5    +81.0    +944.9    +36.5    +1,169.2  +85.6    PASS
``udc_rc``              29,842  10,427 um2  33.5%  0    +212.6    +78.8    +932.8    +35.9    +982.8    +80.2    PASS
``udc_ec``              12,157  4,571 um2   31.6%  0    +423.7    +44.7    +1,030.6  +37.1    +962.7    +40.2    PASS (a)
``udc_smux``            24,849  11,282 um2  33.6%  0    +304.0    +75.1    +1,134.5  +23.2    +987.2    +81.8    PASS
``udc_rbuf``            35,198  16,747 um2  32.4%  0    +182.7    +66.7    +931.8    +27.7    +946.0    +85.5    PASS
======================  ======  ==========  =====  ===  ========  =======  ========  =======  ========  =======  ======

``udc_core_port`` fails. Its 1,792 input bits all go straight into flops,
and hold repair in clock-tree synthesis stopped at the 45% limit after 5,481
buffers (``RSZ-0060``), so the unit has no routed figures and ``make pnr``
fails on it. Every other unit passes, with every net routed. The hold paths
are the artefact described above, because the unit's minimum input delay is
taken from the ideal clock edge. A constraint that models the launching
clock's latency would remove them, but it would change every unit's layout,
and the limit was not raised.

The deal buffer's head geometry register raised ``udc_ife``'s least WC setup
slack from +44.0 ps to +75.5 ps, now at a deal RAM's read enable.

The logs of every run are kept outside the repository for the next attempt.
A detailed route took from 5.5 GB (``udc_pred_bp_decide``) to 18.4 GB
(``udc_ife``, with its RAM macros), the figures that ``syn/pnr_units.txt``
lists. Under the load of CI and two syntheses the early steps of a unit took
13 to 67 minutes and a detailed route 21 to 37 minutes.

Known issues in detail
~~~~~~~~~~~~~~~~~~~~~~

BP is rare next to ICH in the plain and formats random cases, because a
period of 32 pixels or less has at most 32 colours. They code 91 to 2,196 BP
groups a case against 965 to 6,161 ICH groups, and none at the lowest rates
drawn, where the QP stays at the top of the table. These figures were not
taken again after ``random_bp_1`` and ``random_bp_2`` were added. Those two
draw their rates from the upper half of the valid ones, so they never reach
the lowest rates either. ``random_bp_1`` coded 9,624 BP groups against 4,854
ICH groups over its five frames on the RTL and tests of b85b847
(``dv/run_tests.sh --only random_bp_1``, the runner of ``make test``).

The random cases draw 19 subsampled sets. ``random_chroma_1`` to
``random_chroma_4`` draw 9 of 4:2:2 (L = 92 to 784) and 6 of 4:2:0 (L = 92
to 608), at one to four columns and 8 to 12 bits, and ``random_chroma_1``
draws 4:2:2 only. Among the formats draws ``random_formats_4`` (L = 36),
``random_formats_23`` (L = 284) and ``random_formats_24`` (L = 256) draw
4:2:0 and ``random_formats_2`` (L = 244) draws 4:2:2. We printed these draws
with a small driver of the testbench's case reader, not kept in the tree.
No random subsampled slice is narrower than 36 pixels, so narrower
subsampled slices rest on the directed cases.

Every random draw takes a slice height of 8 to 16 lines and one or two slice
rows (``pick(8, 16)`` and ``pick(1, 2)`` in ``dv/tb/udc_tb_case.cpp``).
Taller slices, up to 64 lines, rest on directed cases such as
``tools_tall_slices`` and ``subsampled_tall_slices``, and more slice rows on
cases such as ``tall_picture``.

Four explicit flop enables (the APB response, the entropy coder's length
and status valid, the rate controller's stuffing valid and overflow, and
the packer's words) give the same state as a free-running flop only in
reachable states. This rests on the tests and is not proved.

The previous release's shorter mux pointer paths were proved equivalent to
the longer ones only for steps of at most 8 words per substream. The 7-bit
lengths imply that limit, and ``step_head_words_a`` and
``step_next_words_a`` assert it in every run.

Not run yet
-----------

* A proof of the mux's output words (not only their order) through the
  regular request steps, and a proof of the occupancy bound for any set but
  the one under proof (see `Formal proofs`_).
* Toggle and expression coverage and the coverage of the checkers are not
  collected.
* A slice width of 16 cannot be coded in 4:2:0 at any depth or rate. It
  fails code 8 with two or more columns and code 8 or 9 with one, because
  ``K x rq`` stays below the mux reserve ``X``, so that width is checked in
  ``cfg_validation`` only. A sweep of the model's derivation over every depth,
  slice height and rate (a program not kept in the tree) found no format
  valid below a width of 28 with two or more columns, so only the one-column
  case is particular to 4:2:0, whose narrowest one-column width is 20.
* Layout of the top or of a whole slice core, which is beyond the flow on
  these machines, and a timed gate-level simulation (no SDF).
* The 4:2:2 and 4:2:0 PSNR figures and the 8- and 12-bit 4:4:4 figures are
  printed without a target. ``corpus_depths`` codes the 8- and 12-bit corpus
  with the reset QP table and ``corpus_depths_tables`` with the tables
  proposed for those depths, so that the two can be compared.
