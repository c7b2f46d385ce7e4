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
format.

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

The design's bytes are also compared with the model encoder's. The testbench
measures input stall cycles, the cycle of every output beat, every group's
departure against its deadline ``D`` and the PSNR of the model's decoding
against the source (ffmpeg's psnr filter). The design is built with its bound
checkers, assertions on and a random initial state. An assertion failure fails
its test.

Tests are the case files in ``dv/tests/cases`` plus four random seeds and the
unit tests. ``dv/tests/known_issues.txt`` lists tests that are known to fail,
with a reason. Such a test still runs and is reported, but does not fail the
run.

Unit testbenches
----------------

Only the hardest units have their own testbench, driven with values from the
model: the rate controller (``dv/unit/rc``), the predictor with its line store
(``dv/unit/loop``) and the substream multiplexer with the rate buffer
(``dv/unit/smux``).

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

The rate buffer's rows are not in CI although its unit test passes. Its mutant
m05 (the fetch stops packing the next slice's first bytes into the row that ends
a slice) survives every unit and top-level test, eqy has not been run on it, and
both waivers are taken by m02 and m21. The rate buffer joins CI once m05 has a
test that kills it or a proof.

Not run yet
-----------

* Formal proofs of the occupancy bound and the mux word order at slice width 16
  (``make formal``) are not written.
* Line and branch coverage (``make coverage``) is not collected.
* Index colour history, block prediction, 4:2:2 and 4:2:0 are rejected by the
  design, so only the model and its self-test exercise them.
