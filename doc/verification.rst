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
format. Validation follows the specification's order of status codes. ICH or
BP enabled in 4:2:2 or 4:2:0 gives code 6, and code 11 is reserved, so the
model never raises it for the top level. Only a unit bench that declares a
format or tool missing (``ImplSupports``) still gets it.

Top-level testbench
-------------------

``dv/tb`` drives ``udc_top`` under Verilator with an APB4 driver, an
AXI4-Stream source (full rate, line gaps, random gaps, framing faults) and a
sink with ready patterns (always ready, random, stalls at line ends, long
stalls). Frames come from ffmpeg's lavfi sources listed in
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

The design's bytes are also compared with the model encoder's. The testbench
measures input stall cycles, the cycle of every output beat, every group's
departure against its deadline ``D`` and the PSNR of the model's decoding
against the source (ffmpeg's psnr filter). The design is built with its bound
checkers, assertions on and a random initial state. An assertion failure fails
its test.

Tests are the case files in ``dv/tests/cases`` plus random seeds and the
unit tests. ``random_1`` to ``random_4`` draw 4:4:4 with the tools off, and
``random_formats_1`` to ``random_formats_4`` also draw 4:2:2, 4:2:0 and ICH
and BP in 4:4:4. ``dv/tests/known_issues.txt`` lists tests that are known to
fail, with a reason. Such a test still runs and is reported, but does not fail the
run.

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
latency_sweep_qp        QP level: table held at 0, at QPmax / 2, at QPmax
latency_sweep_hits      history hits: flat, test pattern, text, glyphs, each
                        with at least one ICH group
latency_sweep_mode      prediction mode: MAP (flat), BP (periodic), midpoint
                        (noise), ICH (glyphs), each with a group of its mode
latency_sweep_420       4:2:0 content with the tools off
======================  =====================================================

The ``periodic`` frame repeats a hashed pattern at horizontal periods of 5, 9,
13 and 17 pixels, one per 256-pixel band, so that BP wins over MAP.
``timeline_sweep`` keeps the same measurement with the tools off.

Each point of ``latency_sweep_qp`` must also reach the QP level it is named
for (``check qp_level``). A group that is not flat and not on a slice's first
line takes its QP from the table, and the guard can only raise it. In the
model's trace none of these groups may sit below the level and at least one
must sit exactly at it, and the block's ``QP_HIST`` must hold the model's count
at the level and below it. On the mixed frame the guard lifts most groups of
the two lower tables: 188 of 3,825 stay at QP 0 and 503 at QP 9, while all
3,825 stay at QPmax.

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
with the smallest budget (7,096 bits, one column of width 1,024, 4:4:4 at
12 bpc, ``bpp16 = 188``, BP on), which allows 591 cycles. A stall after a given
packet runs exactly like any longer one until it ends, so one stall of 4,000
cycles shows the first cycle of ``UNDERFLOW``, and shorter stalls step down
from there to the longest one that leaves it clear. The allowed stall must
pass every check with ``UNDERFLOW`` clear. After packets 3, 9 and 14 the
longest stall without ``UNDERFLOW`` was 645 cycles, a margin of 54 cycles.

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

``rbuf_smaller_drb`` follows the set with the largest ``Drb`` (693) at once
with sets of smaller ``Drb``: a 1,012- or 852-pixel slice with a line gap
near 290 cycles in the set and at the input, two columns of 424 with a gap,
no gap, and slices of 16 and 100 pixels. Every group must meet its ``D``.
``rbuf_drb_timeline`` runs the gap pair over three content pairs and must show
one output timeline. The ports do not show whether the rate buffer's next
slice target rose by more than one term in a cycle, so these tests are a
stimulus for that case and do not prove it was reached. The case in which
every term of the next slice is already due at the hand-over cannot be
reached through the ports by our count. We took 200,000 random pairs of valid
sets, groups every 3 cycles and the new frame at its earliest start after the
hold, and the old slice's drain always ended at least 130 cycles before the
new slice's last term fell due.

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
                                               set, header included
link backpressure at the end of a line         ``backpressure_line_end``
spilled chroma word at a frame change          ``line_store_spill``: input
                                               cycles of both frames, and the
                                               write-back of the last and
                                               first group on every core
link stall at the smallest lag budget          ``stall_margin``: allowed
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

The block has one reset, ``rst_n``, so "each reset" is that pin in each
phase. A start of frame offered in the first cycle after the release is taken
and dropped, because reset leaves no valid set, and no core may code a group
for it. A commit written in that cycle derives the reset values and ends
``Tderive`` cycles later. ``reset_pulse`` holds ``rst_n`` low for a single
cycle during input, because the interface sets no shortest reset. It is a
known failure: after a reset of one or two cycles the predictor's checker
still expects the coded groups of the groups the reset dropped
(``exit_latency_a``), while three cycles or more pass.

Unit testbenches
----------------

Only the hardest units have their own testbench, driven with values from the
model: the rate controller (``dv/unit/rc``), the predictor with its line store
and colour history (``dv/unit/loop``), the substream multiplexer with the rate
buffer (``dv/unit/smux``), the index colour history (``dv/unit/ich``, against
the model's history search and update) and block prediction (``dv/unit/bp``,
against the model's BP decision). The history and BP benches fail a run that
never reached one of their listed cases (every index range, a hit at every QP,
padded groups, two and three equal colours in a group; every vector from 3 to
32, ties, equal BP and MAP costs, first lines and gating).

Mutants
-------

``dv/mutants/mutants.tsv`` is a table of deliberate test bugs: one-line faults
drawn with ``shuf`` by ``draw_mutants.py`` across the units, half in control
logic, each with the test expected to catch it. The table was committed before
any mutant ran. ``run_mutants.sh`` applies each fault to a copy of ``rtl/``,
never to the design itself, and runs its test. A build error is not a kill.
The rows of the units listed in ``units_in_ci.txt`` run in CI. A row leaves the
table only when its line is gone or it does not build, and later draws only
add rows. A survivor proved equivalent by eqy is listed in ``equivalent.txt``
with the command that proves it (``equiv.sh``, about ten minutes each, not run
in CI). At most two survivors are waived, in ``waivers.txt``, each with its
reason.

Every unit's rows run in CI. The rate buffer's mutant m05 (the fetch stops
packing the next slice's first bytes into the row that ends a slice) survived
every test until ``unit/smux`` checked the offer on every link type against
the bytes due, with slices that end off an 8-byte boundary (``mux_odd_ends``).
Rows whose line was removed by later design changes (m08, m17, m25) left the
table, three rows were drawn to replace them, and four rows each were drawn
for the colour history and block prediction with ``--unit``. Rows of the rate
controller follow their lines into ``udc_rc_pkg.sv`` after its split.

Not run yet
-----------

* Formal proofs of the occupancy bound and the mux word order at slice width 16
  (``make formal``) are not written.
* Line and branch coverage (``make coverage``) is not collected.
* A slice width of 16 cannot be coded in 4:2:0 at any depth or rate, because
  it fails code 8 (the line budget), so that width is checked in
  ``cfg_validation`` only.
* The 4:2:2 and 4:2:0 PSNR figures and the 8- and 12-bit 4:4:4 figures are
  printed without a target.
