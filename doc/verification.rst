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
=============================================  =================================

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
The rows of the units listed in ``units_in_ci.txt`` run in CI, which is now
every unit. A row leaves the table only when its line is gone or it does not
build, and later draws only add rows. A survivor proved equivalent by eqy is
listed in ``equivalent.txt`` with the command that proves it (``equiv.sh``,
not run in CI). At most two survivors are waived, in ``waivers.txt``, each
with its reason.

The runner keeps two lanes, each on its own copy of ``rtl/`` with half of the
jobs. One lane takes the rows checked by a unit bench and the other the rows
checked by a top-level test. Verilator and the test runs spend most of their
time on one thread, so a single sequence of rows would leave a core idle. The
first build of each lane starts from the objects of ``make test``, and Verilator
output whose text did not change is not compiled again, so only the few
generated files that name the tree's path are rebuilt. A fault in a unit that
every core instantiates can still change most of the generated files of the
top-level harness, and such a row then takes a full compile.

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

==========  ================================================  ==================
Row         Fault                                             Result
==========  ================================================  ==================
m43         statistics of the wrong set cleared at frame end  killed (random_1)
m44         QP histogram counts subtracted                    killed (random_1)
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
arms give the same result, so no test can catch them. ``equiv.sh`` proves both
with eqy. It tries yosys's SAT induction on each partition before SymbiYosys,
because that takes well under a second per partition where SymbiYosys takes
seconds.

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
