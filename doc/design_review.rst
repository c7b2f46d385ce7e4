Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it, working concrete cases through the plan. A second set of cases
against the plan followed. Every fault below was shown with a failing case and
accepted. The table gives the case, its severity, the fix now in the
specification or the design, and the test or run that covers it. A test name
refers to ``dv/tests/cases``. "Not yet covered" means no test in the suite
checks the row yet.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The drain delay was counted in cycles in the latency budget and in
       3-cycle slots in the drain, so at L = 1,024 the initial delay made three
       times the buffer due and D passed ``2L + 128``.
     - high
     - ``Drb`` is in slots everywhere and the latency uses ``3 x (Drb + Xs)``.
     - not yet covered (planned ``latency_l1024``, ``latency_l16``)
   * - R2
     - A 1,024-pixel slice line is 342 groups (1,026 cycles) but arrives every
       1,024 cycles, so back-to-back 4,096-pixel lines stalled the input.
     - high
     - A short last group takes only its real pixels' cycles and the first
       group of a line takes nothing from the previous group in the loop.
     - not yet covered (planned ``zero_stall_4096``)
   * - R3
     - A flat slice ends with almost nothing buffered while the drain still
       makes ``Drb`` groups of rate due, so the packetizer would run short.
     - high
     - The cap bounds the coded bits by the slice budget minus the mux
       reserve, and zero fill completes every slice to exactly ``SB`` bits.
     - not yet covered (planned ``slice_size_mixed``)
   * - R4
     - Noise at 6 bpp with a permissive table overflowed during the initial
       delay, when nothing is removed.
     - high
     - The cap is ``min(R(n), SBX - Z(n))``, so the coded bits never run
       ahead of the rate, and validation rejects a forced group larger than
       the per-group rate (code 8).
     - not yet covered (planned ``noise_6bpp_permissive``,
       ``cfg_validation``; formal occupancy proof)
   * - R5
     - A new set made active at the input start of frame would have coded and
       paced the previous frame's tail under the new set.
     - high
     - Two active sets, the set index in every group tag, a start of frame
       waiting while both sets are in use, padding under the frame's own set.
     - not yet covered (planned ``frames_new_set``, ``framing_error``,
       ``disable_mid_frame``)
   * - R6
     - The reconstruction loop as first drawn took 6 to 9.7 ns against 5.3 ns.
     - high
     - Power-of-two steps, the line-above and source terms combined before
       the loop, size from a prefix rule, the loop synthesized alone first.
     - not yet covered (planned ``make synth`` of the loop and the core)
   * - R7
     - With fewer than four columns the deal buffer filled to its physical
       size and pixels waited longer than the latency limit.
     - high
     - A derived admission limit ``dlim = ceil((m - 1) x L / m) + 8`` stalls
       the input, and ``dlim`` enters ``D``. A column must hold the part of
       its line that arrives while the other columns are fed, so a limit of a
       quarter line per earlier column would idle the cores at m = 2 and 3.
     - not yet covered (planned ``latency_m123``)
   * - R8
     - With one-bit units the mux delay was about 100 groups, so slice width
       16 could not validate.
     - medium
     - 16-bit mux words and a 5-bit minimum unit length give ``M`` of 13 to
       22 groups, and L = 16 validates (8-bit, m = 1, 8 bpp with BP off).
     - not yet covered (planned ``cfg_validation``; formal at L = 16)
   * - R9
     - At L = 1,024 and 8 bpp a line is 23.95 bits per group, so a whole
       number per slot drifted between model and design.
     - high
     - ``r(k) = floor((k+1)B/G) - floor(kB/G)`` from a quotient and remainder,
       one rule for rate control, drain and model.
     - not yet covered (planned ``frac_bpp_l20``)
   * - R10
     - In 4:2:0, line 1 codes Cr and MAP would predict it from line 0, which
       carries no Cr.
     - high
     - A chroma component's line above is the nearest earlier line that
       carried it, and the line store merges fields on write-back.
     - not yet covered: 4:2:0 is not built (rejected with code 11)
   * - R11
     - A write after a valid commit, or during derivation, could change the
       set a start of frame takes.
     - high
     - A commit copies the pending registers into a snapshot; derivation and
       status refer to the snapshot only; the race table of the interface.
     - not yet covered (planned ``reg_races``)

Second review of the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A slice that opens with noise at L = 1,024 and 8 bpp could fill the
       buffer during the initial delay, so bits of its first line left in the
       second line's chunk, about 2,900 cycles after arrival.
     - high
     - Coded bits never exceed ``R(n)``, so every bit is due within the drain
       delay of its group whatever the fill.
     - not yet covered (planned ``latency_noise_start``)
   * - S2
     - Idle slots counted towards a slice's initial delay, so the rate
       controller depended on input timing and the decoder drifted.
     - high
     - Rate control counts groups only; a slice's initial delay is its own
       groups, and idle slots release only a finished slice's bits.
     - not yet covered (planned ``gap_second_row``)
   * - S3
     - In 4:2:0, a Cr mux word could need bits from two lines later, far
       beyond the mux delay.
     - high
     - 4:2:0 carries the line's chroma in substream 1 with a 10-bit minimum
       unit, and substream 2 is unused.
     - not yet covered: 4:2:0 is not built (rejected with code 11)
   * - S4
     - Blanking between lines stops the drain, so a bit could wait through
       two gaps and miss its deadline.
     - high
     - The ``GAP`` register enters ``D`` once per line boundary the drain
       window can span, and ``Drb`` shrinks to keep ``D <= 2L + 128``.
     - not yet covered (planned ``latency_line_gap``)
