Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it, working concrete cases through the plan. A second set of cases
against the plan followed. Every fault below was shown with a failing case and
accepted. The table gives the case, its severity, the fix now in the
specification or the design, and the test or run that covers it. A bare test
name refers to ``dv/tests/cases``. ``unit/rc``, ``unit/loop``, ``unit/smux``,
``unit/ich`` and ``unit/bp`` are the unit benches in ``dv/unit``, and a name in
parentheses after one of them is its scenario. The model self-test is the test
``model``. All of these run in ``make test``. A name ending in ``_a`` is an
assertion and one ending in ``_c`` a cover point of a bound checker in
``rtl/chk``. An assertion fails the test it fires in, while a cover point only
counts and fails no test. "Not yet covered" means no test in the suite checks
the row yet.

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
     - ``Drb`` is in slots everywhere and the latency uses
       ``3 x (Drb + Xs + J)``.
     - ``latency_l1024``, ``latency_l16``
   * - R2
     - A 1,024-pixel slice line is 342 groups (1,026 cycles) but arrives every
       1,024 cycles, so back-to-back 4,096-pixel lines stalled the input.
     - high
     - A short last group takes only its real pixels' cycles and the first
       group of a line takes nothing from the previous group in the loop.
     - ``zero_stall_4096``, ``zero_stall_noise_6bpp``
   * - R3
     - A flat slice ends with almost nothing buffered while the drain still
       makes ``Drb`` groups of rate due, so the packetizer would run short.
     - high
     - The cap bounds the coded bits by the slice budget minus the mux
       reserve, and zero fill completes every slice to exactly ``SB`` bits.
     - ``slice_size_mixed`` (the slice size check runs in every test that
       codes a frame)
   * - R4
     - Noise at 6 bpp with a permissive table overflowed during the initial
       delay, when nothing is removed.
     - high
     - The cap is ``min(R(n) + J x rq, E(n))`` (the credit ``J`` came with
       row B7), so the coded bits never run more than ``J`` groups ahead of
       the rate, and validation rejects a forced group larger than the
       per-group rate (code 8).
     - ``noise_6bpp_permissive``, ``cfg_validation``, ``cfg_derive_sweep``;
       ``make formal`` (occupancy bound by k-induction, one slice to a frame, reset
       QP table at 8 bpp, so the permissive table is covered in simulation only)
   * - R5
     - A new set made active at the input start of frame would have coded and
       paced the previous frame's tail under the new set.
     - high
     - Two active sets, the set index in every group tag, a start of frame
       waiting while both sets are in use, padding under the frame's own set.
     - ``frames_new_set``, ``framing_error``, ``disable_mid_frame``
   * - R6
     - The reconstruction loop as first drawn took 6 to 9.7 ns against 5.3 ns.
     - high
     - Power-of-two steps, the line-above and source terms combined before
       the loop, size from a prefix rule, the loop synthesized alone first.
     - ``make synth TOP=udc_pred_loop`` (+578 ps), slow corner, no wire
       delay. ``make synth TOP=udc_slice_core`` gives +454.5 ps on this
       release's RTL (9c7f481), within the 282 ps margin, on the BP
       decision part and not on the loop.
   * - R7
     - With fewer than four columns the deal buffer filled to its physical
       size and pixels waited longer than the latency limit.
     - high
     - A derived admission limit ``dlim = ceil((m - 1) x L / m) + 8`` stalls
       the input, and ``dlim`` enters ``D``. A column must hold the part of
       its line that arrives while the other columns are fed, so a limit of a
       quarter line per earlier column would idle the cores at m = 2 and 3.
     - ``latency_m123`` (latency at m = 1 to 3, and at m = 2 and 3 an input
       stall within 64 cycles of cores that never wait)
   * - R8
     - With one-bit units the mux delay was about 100 groups, so slice width
       16 could not validate.
     - medium
     - 16-bit mux words and a 5-bit minimum unit length give ``M`` of 13 to
       26 groups (26 in 12-bit 4:2:0), and L = 16 validates (8-bit, m = 1,
       8 bpp with BP off).
     - ``cfg_validation``, ``latency_l16``, ``latency_tools`` (L = 16 with
       ICH); ``make formal`` at L = 16 (occupancy by k-induction, mux words
       bounded)
   * - R9
     - At L = 1,024 and 8 bpp a line is 23.95 bits per group, so a whole
       number per slot drifted between model and design.
     - high
     - ``r(k) = floor((k+1)B/G) - floor(kB/G)`` from a quotient and remainder,
       one rule for rate control, drain and model.
     - ``latency_l1024`` (the row's case, 8,192 bits over 342 groups with
       a remainder of 326), ``random_1`` to ``random_4`` (a nonzero
       remainder in every set drawn). Each compares the bytes with the
       model encoder and checks the slice size. ``frac_bpp_l20`` does not
       exercise the remainder, because its 168 bits a line over 7 groups
       give a whole 24 bits a group.
   * - R10
     - In 4:2:0, line 1 codes Cr and MAP would predict it from line 0, which
       carries no Cr.
     - high
     - A chroma component's line above is the nearest earlier line that
       carried it. The line store keeps one lane per component and writes
       only the components a group codes, so a 4:2:0 lane holds the last
       line that carried its component.
     - ``chroma_420``, ``slice_first_groups_subsampled``,
       ``latency_sweep_420``, ``unit/loop`` (``loop_ycc420``)
   * - R11
     - A write after a valid commit, or during derivation, could change the
       set a start of frame takes.
     - high
     - A commit copies the pending registers into a snapshot, and derivation
       and status refer to the snapshot only. The interface note lists the
       outcome of every race (section Requests that meet in one cycle).
     - ``reg_races``, ``apb_writes_mid_frame`` (writes without a commit
       during a frame leave it and the next frames on the ready set)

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
     - ``latency_noise_start``
   * - S2
     - Idle slots counted towards a slice's initial delay, so the rate
       controller depended on input timing and the decoder drifted.
     - high
     - Rate control counts groups only; a slice's initial delay is its own
       groups, and idle slots release only a finished slice's bits.
     - ``gap_second_row``
   * - S3
     - In 4:2:0, a Cr mux word could need bits from two lines later, far
       beyond the mux delay.
     - high
     - 4:2:0 carries the line's chroma in substream 1 with a 10-bit minimum
       unit, and substream 2 is unused.
     - ``chroma_420``, ``corpus_subsampled``, ``latency_sweep_420`` (one D
       and one timeline), ``random_formats_4``, ``random_formats_23`` and
       ``random_formats_24`` (one 4:2:0 set each, L = 36, 284 and 256).
       ``random_formats_23`` is on the known-issues list for its BP
       requirement, so ``make test`` reports it as a known failure whatever
       its 4:2:0 run shows.
   * - S4
     - Blanking between lines stops the drain, so a bit could wait through
       two gaps and miss its deadline.
     - high
     - The ``GAP`` register enters ``D`` once per line boundary the drain
       window can span, and ``Drb`` shrinks to keep ``D <= 2L + 128``.
     - ``latency_line_gap``

Review of later changes
-----------------------

Two changes to the plan were reviewed in the same way by a reviewer who had no
part in them: the slice-start rate credit ``J`` (row B7) and the dealing of
subsampled chroma, where a group that codes a Cb unit waits for a pixel of the
next group. The reviewer recomputed the derived values for L = 16, 20 and
1,024, one and four columns, 6 and 12 bpp, gap 0 and 64, 4:4:4 and 4:2:0, and
ran set changes with equal ``D`` and different ``J``, link stalls at the lag
budget over a slice start, and full-rate 4:2:x input with four columns. No
fault in the design, the model or the budgets was shown. Four statements of
the documents were wrong or incomplete (the waited-for pixel of a line's last
Cb unit, the argument for ``R(n - K) <= cap(n)`` under a smaller ``K``, the
direction of ``Drb`` after which a slice's bytes are due early, and ``Xs``
missing from the latency guarantee) and were corrected. The stall margin at
the smallest lag budget, then given as 7,096 bits (row L3), was under 45
cycles.

The block-prediction decision was changed later (a bias for the mode bits at
the QP of group ``n - 2``, entry after two wins with one vector) together with
``maxSe``, which lost its BP term in exchange for a lowest QP of BP groups. A
reviewer with no part in the change read the specification and the model's
decision code and worked the first groups of a line, ties at the bias, history
and midpoint groups between BP groups, the QP crossing the bound between
groups ``n - 2`` and ``n``, the repeat code after a suppressed BP group, and
the largest unit of every mode at 8, 10 and 12 bits through it. The rows below
are what was shown. The decision itself held in every case.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - With the BP term gone from ``maxSe`` and the QP bound stated only as an
       encoder decision, an 8-bit BP group at QP 0 after a group of residual
       size 0 takes 45 bits of substream 0 against a ``maxSe`` of 35, so a
       decoder's funnel runs dry. A model copy without the bound failed its
       size check at 8, 10 and 12 bits.
     - high
     - ``QPbp = 6`` is a bitstream rule of P-mode with BP, the same at every
       depth, and a decoder rejects a BP group below it. The largest BP luma
       unit from ``QPbp`` on is ``4 x bpc + 1`` bits.
     - model self-test (every width, size and code at 8, 10 and 12 bits),
       ``bp_min_qp_a`` in every run, ``unit/loop`` (``loop_bp``)
   * - L2
     - A decision suppressed by the bound left ``on`` undefined: with ``on``
       following the decision, 10-bit group 39 after a suppressed group 38
       codes midpoint and group 40 BP with the repeat code, and with ``on``
       cleared both code MAP. Both streams decode, so an encoder and its model
       could disagree.
     - medium
     - ``on`` follows the decision, whatever mode the group is coded in.
     - ``unit/loop`` (``loop_bp`` compares the mode and repeat code of
       every group with the model, decisions below ``QPbp`` included).
       ``latency_sweep_mode`` codes BP groups, and every test fails when
       the design's bytes differ from the model encoder's, so a design
       that reads ``on`` otherwise than the model fails there.
   * - L3
     - The smallest lag budget given for code 10, 7,096 bits, came from a BP
       set whose ``X`` no longer grows with BP. A sweep of every legal
       configuration gives 7,098 bits (one column, width 1,024, 4:2:0,
       12 bpc, ``bpp16`` 188).
     - medium
     - The specification gives 7,098 bits, and the stall test moved to that
       set.
     - ``stall_margin``, ``stall_margin_bp``, ``cfg_derive_sweep``
   * - L4
     - The ``maxSe`` list and the code-8 example still named BP.
     - low
     - Wording corrected.
     - none (text)

The decision was changed again to weigh BP against MAP in estimated bits at
the QP of group ``n - 2`` in place of the bias, with the two-win entry kept
and a running vector charged the repeat code less a margin of 2 bits, and BP
units were given a predicted size of 0. ``QPbp`` and ``maxSe`` did not
change. Two reviewers with no part in the change read the specification, one
its first form (no entry rule, runs charged as MAP) and one its final form
with the reference model, and worked through it a vector that changes between
groups ``n - 3``, ``n - 2`` and ``n``, line starts inside the window
(``k`` from 2 to 13) and short last groups (L = 16, 20, 52), QP at and just
below ``QPbp`` at 8, 10 and 12 bits against ``maxSe``, the overflow
guarantee and the mux's minimum unit length, BP on the first line and the
first group of a slice, and the repeat code after ICH, midpoint and
below-floor groups. ``maxSe``, the overflow guarantee and the mux rules held
for every BP unit. The rows below are what was shown.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - The estimate charged every unit a one-bit prefix, but a BP unit is
       coded against a predicted size of 0, so its prefix grows with its
       width. 10-bit RGB, QP 6, a running vector with exact luma and a chroma
       difference of 1,008 for both predictors: the estimate let BP win at
       51 against 51, while BP takes 65 bits and MAP 49.
     - medium
     - The BP estimate counts ``4 z`` per unit and one more bit for a luma
       unit of nonzero size. With it no RGB frame of ``corpus_8bpp`` codes
       below its BP-off figure in the model.
     - ``unit/bp`` (decisions against the model), ``corpus_8bpp``,
       ``bp_periodic``
   * - E2
     - ``D + h`` needs 14 bits and the width table implied 13. 12-bit RGB,
       Co 8,191 against 1 at QP 2: a 13-bit sum wraps to 0 and gives
       ``z = 0`` in place of 13, which flips the win.
     - medium
     - The width table lists ``D + h`` at 14 bits, and the design's sum is
       14 bits wide.
     - ``unit/bp`` (``bp_sum_edges_12``, ``bp_sum_edges_8_10``), which
       checks each decision against the model. Both scenarios must reach the
       largest luma and chroma ``D + h`` of each of their sets (8-, 10- and
       12-bit RGB, 12-bit YCbCr). Only in 12-bit RGB, whose chroma is 13
       bits wide, must ``bp_sum_edges_12`` also reach ``2^13 - 1`` and
       ``2^13`` and a run decision in each direction that a 13-bit sum would
       flip. ``bp_sum_edges_8_10`` reaches neither sum. A copy of
       the design with a 13-bit sum failed ``bp_sum_edges_12`` and passed
       every other ``unit/bp`` scenario.
   * - E3
     - On a flat area after a run, the running vector wins the tie
       ``E(0, 7) = 17 <= 15 + 2``, and each group takes 7 bits of substream 0
       where MAP takes the 5-bit minimum.
     - low
     - None. The margin keeps an exact vector in use where MAP's quantized
       residuals are 0 at a high QP, and the specification states its cost.
     - ``bp_periodic`` (gain), ``corpus_8bpp`` (no frame more than 0.5 dB
       below BP off, and the RGB mean not below it)
   * - E4
     - The group syntax said ``10 111`` is not allowed when no earlier group
       "used BP", while the decision's "uses BP" includes groups chosen below
       ``QPbp`` and coded with MAP. Groups 4 and 5 chosen with v = 3 at QP 5
       and group 6 at QP 6: the encoder codes ``10 110`` and the vector, and
       a decoder reading the syntax the decision's way could accept
       ``10 111``.
     - low
     - The syntax names the last group of the line coded in BP mode, and
       the size-prediction rule reads "``ps(c)`` becomes its ``rsize``".
     - the model decoder, which reads the design's bytes in every test and
       rejects such a ``10 111``, ``unit/loop`` (``loop_bp``), and the
       model self-test (``decode_rejects_bp_repeat_after_gated``,
       ``decode_rejects_bp_repeat_line_start``). It rewrites the ``10 110``
       of a line's first BP group to ``10 111`` and expects the decoder to
       reject it, once after groups chosen for BP at QP 5 and coded with
       MAP and once on the vector that ended the line before.
   * - E5
     - A running group after a group chosen below ``QPbp`` with another
       vector is charged the 7-bit repeat code but codes ``10 110`` and its
       vector (12 bits).
     - low
     - The specification states that the 7 bits assume the repeat code. The
       decision stays exactly defined.
     - ``unit/bp``, ``bp_periodic``
   * - E6
     - The padded pixels of a short last group are predicted like real ones.
       Width 52, period-3 content: on line 0 BP predicts the real pixel
       exactly but misses the padded ones, and the group is coded in
       midpoint mode at 52 bits where a residual of 0 on the padding would
       give 17.
     - low
     - None yet. Coding the padding with residual 0 is an encoder decision
       that would change the model and the design together.
     - not yet covered
   * - E7
     - The specification does not say what a decoder does with a BP vector
       that reaches before the line start (``i - v < 0``). Only a stream that
       breaks the rule is affected.
     - low
     - Such a stream is invalid. A decoder reports an error for the slice
       that names the group and outputs no picture for the frame, and the
       model's decoder does so. The encoder never sends such a vector.
     - model self-test (``decode_rejects_bp_before_line``, a vector
       rewritten to ``i + 1`` is rejected and ``i`` decodes)

The take of the packetizer was then registered, with the rate buffer's offer
count and 16 offered bytes leaving from flops, and the packetizer subtracts its
takes in flight from each count. The change was reviewed in the same way, with
a beat that spans two columns with the second column one byte short and the
full beat from that column in the next cycle, a partial line end followed at
once by column 0, a link stall at the smallest lag budget, a reset with takes
in flight, header beats and frames with fewer columns. The view of each column
never passed the bytes due and present, the offered bytes started at the right
byte after every take, and the stall without ``UNDERFLOW`` at the smallest
budget grew from 645 to 661 cycles. The spans are run in ``odd_widths_columns``
and ``take_drain_lines``, the partial line ends in ``frac_bpp_l20`` and
``take_drain_lines``, where a stalled link's backlog drains at up to a beat a
cycle, and the reset in ``reset_mid_traffic``, ``reset_phases`` and
``reset_takes_in_flight``. No cover point shows that a spanning beat ever waits
on its second column. Two spans in a row need a chunk under 16 bytes, which no
valid set with two or more columns has, because ``G x Smin <= B - X`` keeps the
chunk at 17 bytes or more. The rows below are statements of the documents that
the change left wrong.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - The timing budget still gives the packetizer 2 cycles and the fixed
       stages 34. A line beat whose last byte shows in ``rbuf_pkt_count`` in
       cycle ``t`` is in ``count_q`` at ``t + 1``, is taken then, reaches
       the lane register at ``t + 2`` and the port at ``t + 3``.
     - low
     - The packetizer row reads 3 cycles. With the slice core's port
       register the fixed stages are 36, and with both waits 53, which stay
       within ``Cpipe`` (56).
     - ``latency_l16`` and every other latency test, which check the sum at
       the ports
   * - P2
     - The note says every signal between the cores and the packetizer
       reaches a flop through at most one compare or mux level. The offered
       bytes pass the byte select of the take, the column select and the
       header select before the lane register. In ``make synth TOP=udc_pkt``
       the worst path runs from ``rbuf_pkt_data[70]`` through 11 cells
       (431 ps after the 375 ps input delay) to ``lanes_q[97]``, with
       1,032.8 ps of slack.
     - low
     - The note names the three selects on the offered bytes. The unit meets
       its margin, and the wire from the cores has not been timed at the top.
     - none (text)
   * - P3
     - The note says no take changes the stored bits that the stop rule
       reads. A fetch out of the SRAM waits for room in the ring, and that
       room opens when the take reaches the rate buffer. With one column
       draining a backlog, a take decided in cycle ``t`` lowers the ring's
       count at ``t + 2`` in place of ``t + 1``, so the next 8 bytes leave
       the SRAM a cycle later.
     - low
     - The note gives the real reason the budget holds. During a stall no
       take is made, and the ring, now 24 bytes larger, keeps 192 more due
       bits out of the SRAM than before, which more than covers the cycle.
     - ``stall_margin`` (longest stall without ``UNDERFLOW`` 661 cycles
       against 591 allowed)
   * - P4
     - The verification note still gives the stall figures of the 40-byte
       ring, 645 and 651 cycles in ``stall_margin`` and ``stall_margin_bp``.
       They now measure 661 cycles (margin 70) and 664 cycles (margin 71)
       after packets 3, 9 and 14. The microarchitecture note gives the gain
       as 16 to 19 cycles, and ``stall_margin_bp`` gains 13.
     - low
     - Both notes take the measured figures, with ``stall_margin_m2`` at
       2,553 cycles (margin 89) and ``stall_margin_m3`` at 2,051 cycles
       (margin 99).
     - ``stall_margin``, ``stall_margin_bp``, ``stall_margin_m2``,
       ``stall_margin_m3``

In this release the rate controller stopped keeping a raw copy of each set.
It reads the fields from the slice core's port copy, which holds a set from its
load strobe to the next, and forms its values from that copy on the strobe. The
formed values are current one cycle after the strobe and the derived values two
cycles after it, so ``SetLoadCycles`` went from 3 to 2. We worked two cases
through the port copy in ``udc_slice_core``, ``udc_rc_set``,
``request_set_loaded_a`` and the set write path of ``udc_cfg``. No fault was
shown, and the row below records the cases and the checks that cover them.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - None shown. Two load strobes of one set reach the controller in
       cycles ``t`` and ``t + 1``. ``formed_q`` takes the first set at the
       end of ``t`` and the second at the end of ``t + 1``, so at the end of
       ``t + 1`` ``derived_q`` loads the second set's fields beside the first
       set's formed values. That mix holds in ``t + 2`` only, and the derived
       values are current from ``t + 3``. In the second case ``udc_cfg``
       writes a set in its bind cycle ``w``, the port copy takes it at the
       end of ``w + 1`` and shows it with the controller's strobe in
       ``w + 2``, and the derived values are current from ``w + 4``.
     - none
     - None needed. A request in ``t + 1`` or ``t + 2`` fires
       ``request_set_loaded_a``, which rejects a request within
       ``SetLoadCycles`` cycles of its set's strobe. Two strobes of one set
       in consecutive cycles never occur at the top, because a bind sets the
       set's busy flag and only the packetizer's end of that set's frame
       clears it. Counted from the port copy's load, a set written exactly
       ``CfgSettleCycles`` before its first request gives a request at
       ``w + 5``, one cycle after the derived values are current. Counted
       from ``udc_cfg``'s write, a request at ``w + 4`` still finds them
       current, although ``request_set_settled_a`` rejects it. In the design
       the first request comes at ``w + 6`` at the earliest. The front end's
       ``settle_a`` asserts that no group of the set is issued before
       ``w + 4``, the core registers the group at its port, and pred asks
       for the QP a cycle later.
     - ``request_set_loaded_a`` in every run. ``unit/rc`` rewrites the sets
       between frames, mostly with other configurations, checks every QP and
       stuffing count against the model and fails unless a first request of
       a rewritten set comes exactly at the settle bound (``w + 5``). It
       never gives one set two strobes in consecutive cycles. ``set_copy_p`` in
       ``dv/formal/udc_rc_formal.sv`` (``make formal``) proves the formed and
       derived values equal to their inputs from the second and third cycle
       after reset, with a constant set strobed every cycle, so it shows
       neither a set change nor the mixed cycle. No test gives one set two
       different values in consecutive strobes.

Faults found while building
---------------------------

Tests and designers found these faults in the plan or the first
specification. Each changed the specification as stated.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - With m = 2 or 3 and a never-idle source, an admission limit of a
       quarter line per earlier column idled each core for about half a line
       per line.
     - high
     - ``dlim = ceil((m - 1) x L / m) + 8``.
     - ``latency_m123`` (input stall at m = 2 and 3 at most 64 cycles above
       cores that never wait, 4,160 and 2,112 cycles)
   * - B2
     - L = 20, m = 1, 8-bit, 6 bpp validated, but a slice at ``QPmax`` needed
       952 bits against 810 available, so the exact slice size failed on
       noise.
     - high
     - Code 8 also checks ``Ns x Smin <= SB - X`` (one column) or
       ``G x Smin <= B - X`` (several columns).
     - ``cfg_validation``, ``cfg_derive_sweep``
   * - B3
     - At L = 256, m = 4 the last groups of a column-0 line waited in the deal
       buffer and then, because their last bits fell into the next chunk
       with the mux words requested ahead, for the other columns' chunks:
       up to 140 cycles late.
     - high
     - With several columns the cap keeps every bit of a line, mux reserve
       included, inside the line's chunk.
     - ``latency_columns_l256``, ``timeline_sweep``
   * - B4
     - A frame whose set has a smaller ``D`` than the previous frame's waited
       behind the previous frame's tail and was up to 460 cycles late.
     - medium
     - The start of such a frame is held ``D_prev - D`` cycles after the
       previous frame's last beat.
     - ``frames_smaller_d``
   * - B5
     - Starting every slice from a full fullness measure kept the first lines
       of every slice at a high QP.
     - medium
     - Fullness is ``C(n) - R(n - K)`` and starts at 0; the guard holds the
       first groups to the rate.
     - ``unit/rc`` (QP and stuffing of every group against the model),
       ``corpus_8bpp`` (fails when the mean PSNR of a run is below 40 dB)
   * - B6
     - The lag budget assumed a quarter chunk of interleave backlog per
       earlier column; with m = 2 and 3 the real backlog is larger, so
       ``DRV_LAG`` overstated the stall the link may take.
     - low
     - ``Bint = 8 x ceil((m - 1) x chunk_size / m)``.
     - ``cfg_derive_sweep`` (value), ``stall_margin_m2``,
       ``stall_margin_m3`` (a stall of the budget raises no ``UNDERFLOW``
       and the output is exact, a stall of the budget with a quarter chunk
       per earlier column raises it)
   * - B7
     - Group 0 of a slice could spend only ``r(0)`` bits because
       ``C(n) <= R(n)``, and the guard had to fit three midpoint-size groups,
       so every slice started near QP 16 and the clean corpus frames lost
       most of their PSNR in their first ten groups.
     - medium
     - A slice-start rate credit ``J`` of up to 4 groups,
       ``cap(n) = min(R(n) + J x rq, E(n))``, taken from the slack above the
       smallest valid ``K`` so that ``D`` and ``lag`` keep their values and
       no configuration stops validating; ``J`` is in the header.
     - ``cfg_derive_sweep``, ``unit/rc``, every latency test,
       ``corpus_8bpp`` (mean PSNR of at least 40 dB)
   * - B8
     - After a set change to a much smaller lag budget, the rate buffer's
       stop compared the previous frame's interleave backlog with the new
       set's budget, so a ready link raised ``UNDERFLOW`` and 15 groups of
       the new frame were late.
     - medium
     - The stop and ``UNDERFLOW`` use the budget of the set whose bytes are
       waiting; during a set change the input is held on physical room
       only, and ``Bint`` follows the specification's formula.
     - ``backlog_to_small_lag``, ``unit/smux`` (``mux_small_lag``)
   * - B9
     - After a set change to a smaller ``Drb``, several rate terms of the next
       slice could already be due when the current slice ended, and the rate
       buffer added them one per cycle, so a byte was offered a cycle late.
     - low
     - A spare rate sequencer follows the next slice's due terms while the
       current slice drains and hands them over in one step.
     - ``unit/smux`` (``mux_drb_drop`` must find 8 or more terms of the next
       slice due as a slice ends and finds 33, ``mux_420`` 3, ``mux_sets``
       272). The rate buffer checker's cover point ``lead_terms_c`` was hit
       in ``rbuf_smaller_drb``, ``rbuf_drb_timeline`` and
       ``frames_smaller_d``, but no test there fails without it.
   * - B10
     - In 4:2:x a slice whose last group codes no substream-1 unit (even
       ``G``) ended without that substream's last word flagged, so bits
       spilled into the next slice.
     - high
     - A substream closes at its own last unit of the slice.
     - ``chroma_422``, ``chroma422_l16``, ``corpus_subsampled``
   * - B11
     - In 4:2:x with a chroma line of ``12n + 6`` samples (L = 36, 60, 252),
       the last unit spilled into a word that was never written, so the
       next line read a stale word.
     - high
     - The spill word is written two cycles after the word before it.
     - ``chroma_widths``, ``random_formats_4``
   * - B12
     - After a set change to a smaller ``Drb``, a slice waiting behind
       slices that were already fully due was tracked from its first term
       only once the oldest slice ended, so the offer fell a term behind per
       cycle until it caught up.
     - low
     - The spare sequencer also takes a slice's last term and moves to the
       next slice in the cycle its slice becomes fully due.
     - ``unit/smux`` (``mux_sets``) and ``rbuf_smaller_drb``, both with the
       rate buffer checker's ``spare_keeps_up_a``
   * - B13
     - A frame could start in the cycle its set's packetizer copy became
       current, and the header still read the configuration sets directly.
     - low
     - The header is built from the packetizer's copy, which is taken one
       cycle before the frame can start.
     - ``copy_margin_a`` in every run, ``frames_new_set``
