Uyuni-DCE microarchitecture
===========================

The block is one clock domain. ``udc_top`` holds the register file and
derivation engine (``udc_cfg``), the input front end (``udc_ife``), four slice
cores (``udc_slice_core``), the packetizer (``udc_pkt``) and the status unit
(``udc_stat``). A slice core wires the line store (``udc_lbuf``), predictor and
quantizer (``udc_pred``), rate controller (``udc_rc``), entropy coder
(``udc_ec``), substream multiplexer (``udc_smux``), rate buffer
(``udc_rbuf``) and index colour history (``udc_ich``). The predictor contains
block prediction (``udc_pred_bp``), its front end (``udc_pred_front``) and the
reconstruction loop (``udc_pred_loop``). Block prediction is built from a
search part (``udc_pred_bp_search``) and a decision part
(``udc_pred_bp_decide``). The history is built from four parts
(``udc_ich_match``, ``udc_ich_window``, ``udc_ich_select`` and
``udc_ich_store``). Shared types are in ``udc_pkg``.

::

            APB                                                     irq
             |                                                       ^
          udc_cfg ---- cfg_sets[1:0] ---> every unit             udc_stat
             |  ^                                                    ^
    s_axis -> udc_ife --groups--> udc_slice_core x4 --bytes--> udc_pkt -> m_axis

    slice core:  ife -> pred (bp, front, loop) -> ec -> smux -> rbuf -> pkt
                        |     ^   ^   |     ^
                       lbuf   rc  ich-+     +-- rc (stuffing)

The reset synchronizer (``udc_rst_sync``) releases ``rst_n`` through two
flops, and its last stage drives every asynchronous reset. A second flop with
the same reset (``rst_ife_run``) is set once by the first stage and gates
``s_axis_tready``, so the input is not ready during reset and is ready in the
first cycle after the release. It is a separate flop because the reset tree is
unbuffered before placement, and a data pin on it would be timed through a net
of about 34,000 loads. It is set rather than shifted because synthesis would
merge it with the last stage.

Configuration sets
------------------

``udc_cfg`` holds two active sets, ``cfg_sets[0]`` and ``cfg_sets[1]``, as one
packed array of ``udc_cfg_t`` that every unit reads. A frame is bound to a set
when its start is accepted, and the set index (``set_id``) travels in the tag of
every group, so a unit always reads ``cfg_sets[tag.set_id]`` for the group in
hand. ``udc_cfg`` writes a set only while it is free, so a set never changes
under a frame.

A set is quasi-static. Inside a slice core every unit reads the core's own
registered copy of ``cfg_sets`` (see `Slice core ports`_), which holds each
set from its load strobe to the next. Block prediction, the entropy coder, the
rate controller and the predictor's front end read the plain fields they need
from that copy, and the input front end reads ``cfg_sets`` itself. A slice
core reads a new set no earlier than 4 cycles after it shows on ``cfg_sets``.
The front end issues the first group of a frame no earlier than 5 cycles
after ``ife_cfg_start`` (2 cycles of input register and colour transform, 3
from the deal buffer write to the issue). Its checker asserts the weaker bound
of ``CfgSettleCycles`` (4) cycles after ``ife_cfg_start``, which is what the
units rely on. The core's port registers delay the sets, the strobe and the
groups by the same cycle, so the units see the same spacing, and a group of a
new set reaches them no earlier than 3 cycles after the set's strobe.

Some units keep small registers of their own per set. A register that holds a
value derived from the set keeps that logic off the unit's paths. A plain copy
of a field inside a core loads from the port copy on the same strobe, so it
holds the same bits a cycle later. Its only use is physical: the unit's logic
starts from flops that can be placed beside it, and the port copy, which fans
out to every unit of the core, drives only their inputs. These copies date
from before the core registered its sets, and no layout of a whole slice core
has shown whether they are needed. They are marked "local flops" below.

==================  ===============================  ==============  ======================================
Unit                Registers of each set            Loads           Reason
==================  ===============================  ==============  ======================================
``udc_ife_deal``    line geometry of the head frame  when the frame  keeps the configuration unit's
                    and the frame behind it: width,  becomes the     registers, the set select and the
                    last chroma position, format     head, or on     derivation off the read stage, because
                    flags, last line of the slice    its bind        the front end has no port copy of the
                    and of the picture               behind another  sets
``udc_pred_front``  flatness threshold of each       on the strobe   keeps the shift by bit depth off the
                    component, 4:4:4 flag                            flatness compare at the group's arrival
``udc_lbuf``        slice width, chroma format,      on the strobe   local flops
                    group count
``udc_lbuf``        lane geometry                    1 cycle later   keeps the multiply and subtract off the
                                                                     window pick and the write-back place
``udc_ich_match``   ``wide`` of each component,      on the strobe   the comparators, whose path from the
                    enable (``ich_en`` and 4:4:4)                    group port is the match part's longest,
                                                                     start from local flops and not from the
                                                                     port copy that fans out to every unit
``udc_rc_set``      formed values                    on the strobe   keeps compares, shifts and adds off the
                                                                     request and size paths
``udc_rc_set``      derived values                   1 cycle later   keeps the clamps, saturations and sums
                                                                     on the formed values off the request
                                                                     path
``udc_smux``        active substream mask, words of  on the strobe   keeps their compare and adder off the
                    the first step                                   step path
``udc_smux``        ``M``, ``maxSe``                 on the strobe   local flops
``udc_rbuf``        chunk size, columns, lag,        on the strobe   local flops
                    ``maxSe``, ``rq``, ``M``, flag
                    of three substreams
``udc_rbuf``        ``Bint``, bits of a group,       1 cycle later   splits the limits' derivation, the
                    groups in flight                                 division by ``m`` in this stage
``udc_rbuf``        lag budget, room limit           2 cycles later  the sums and the product of the groups
                                                                     in flight and their bits, so that the
                                                                     stop rule compares flops
``udc_rbuf_sched``  ``G``, chunk size, ``rq``,       on the strobe   local flops
                    ``rr``, ``Ns``, ``Drb``, slice
                    size in bytes
``udc_pkt``         header and line fields           on the bind of  the packetizer has no port copy of the
                                                     a frame to the  sets, so its header and line paths start
                                                     set             from local flops
==================  ===============================  ==============  ======================================

The registers inside the cores load on ``cfg_sets_load``. Bit ``s`` is the
registered bind of set ``s`` (the one the packetizer receives as
``cfg_pkt_frame_valid``), so it is high for one cycle, the first in which
``cfg_sets[s]`` holds the new set. The core's port copy loads on it, and the
core delays it by a cycle for the units. No unit compares a set with its
copy. Where a unit derives its registers in stages (the line store's geometry,
the rate controller's derived values, the rate buffer's limits), each later
stage loads one cycle after the stage before it, on the strobe delayed in a
flop. The line store's geometry and the rate controller's derived values are
current 2 cycles after the strobe, before the first group of the set arrives.
The rate buffer's limits are current 3 cycles after it and are first used at
the first drain slot of the set's frame. The rate buffer store reads the slice
size from the schedule's registers. The configuration checker asserts that a
set changes only in the cycle after its bind and that the strobe is high in
exactly that cycle.

=========================  ========  =================================================
Signal                     Dir       Meaning
=========================  ========  =================================================
``cfg_ife_start_ok``       cfg>ife   a ready, enabled set and a free slot exist
``cfg_ife_start_drop``     cfg>ife   no valid set, or the ready set is disabled
``cfg_ife_set_id``         cfg>ife   slot the next frame will take
``cfg_ife_start_latency``  cfg>ife   ``D`` of the ready set, for the start hold
``cfg_sets_load``          cfg>core  pulse per set: the set was written in the cycle
                                     before, and its copies load at the cycle's end
``ife_cfg_start``          ife>cfg   pulse: a start of frame was accepted with
                                     ``cfg_ife_start_ok``; the ready set is copied into
                                     the slot in this cycle
``cfg_pkt_frame_valid``    cfg>pkt   pulse with ``cfg_pkt_frame_set``: a frame was bound
``pkt_cfg_frame_done``     pkt>cfg   pulse with ``pkt_cfg_frame_set``: the frame's last
                                     packet has been sent, its slot is free
=========================  ========  =================================================

Group stream
------------

``udc_ife`` deals pixels to one deal buffer per column and issues groups of
the column to its core as ``udc_sgroup_t`` with ``ife_core_group_valid``. Pixels
are in the coded colour space. There is no ready. The front end keeps a
cadence: after a group with ``last_pix + 1`` real pixels, the next group of the
column is issued no earlier than ``last_pix + 1`` cycles later, so groups inside
a line are at least 3 cycles apart and the first group of a line can follow a
short last group after 1 or 2 cycles. The front end issues a group only when
all its pixels are in the deal buffer. ``rbuf_ife_stop`` holds the next group
while asserted. It is the core's stop registered once more in ``udc_top``, so a
stop decision holds the issue ``RbufStopLatency`` (2) cycles later. A group
reaches the units of its core ``CoreInLatency`` (1) cycle after the issue.

In 4:2:2 and 4:2:0 a group that codes chroma unit ``u`` of component ``c``
carries chroma samples ``3u`` to ``3u + 2`` of that component in
``pix[0..2][c]``, padded by repeating the last real chroma sample. A component
the group does not code is zero, and luma padding applies to component 0 only.
Chroma sample ``t`` arrives in the even slot of pixel ``2t``, so a group that
codes a Cb unit also waits for pixel ``min(6u + 4, L - 2)``, which belongs to
the next group unless the unit is the last of its line. When a group needs two
new deal-buffer words, the first is read alone a cycle earlier, so 4:4:4 reads
and timing are unchanged.

The tag (``udc_gtag_t``) is produced by the front end and carried through pred,
ec, smux and rbuf. It names the frame's set, the frame, slice and line
boundaries, the slice's first line, the chroma components the line carries,
the line and group numbers and the number of real pixels.

Slice core ports
----------------

In a chip the four cores are placed apart from the front end, the
configuration unit, the packetizer and the status unit. Every signal across a
core's boundary therefore leaves a flop and passes at most a compare or a mux
before the first flop on the other side. The core's port unit
(``udc_core_port``) registers the group and set inputs and feeds every unit
from those flops, and it registers the stop and the two sticky events once
more on their way out. The group payload register has an enable and no reset,
and its valid is reset. The slice core, the top and the other parents hold
only instances and wires, so every cell of the design lies in a unit that is
laid out.

=========================  ===  ==================================  ==================================
Port                       Dir  Driven by                           First flop on the other side
=========================  ===  ==================================  ==================================
``cfg_sets``               in   ``sets_q`` (``udc_cfg``)            ``cfg_sets_q``, per set, loaded on
                                                                    ``cfg_sets_load``
``cfg_sets_load``          in   ``frame_valid_q`` and a compare of  ``cfg_sets_load_q``
                                ``frame_set_q`` (``udc_cfg``)
``ife_core_group_valid``   in   ``slot_count_q`` and ``wait_q``     ``ife_core_group_valid_q``
                                compares, gated by the registered
                                stop (``udc_ife_deal``)
``ife_core_group``         in   ``slot_group_q``, picked by         ``ife_core_group_q``, loaded on the
                                ``slot_rd_q`` (``udc_ife_deal``)    group valid
``core_ife_stop``          out  ``core_ife_stop_q``                 the issue gate of the column's deal
                                (``udc_core_port``), from           buffer, before its group queue
                                ``stop_q`` (``udc_rbuf``)           registers (``udc_ife_deal``)
``core_stat_underflow``    out  ``core_stat_underflow_q``           an OR of the cores, before
                                (``udc_core_port``), from           ``irq_status_q`` (``udc_stat``)
                                ``underflow_q`` (``udc_rbuf``)
``core_stat_overflow``     out  ``core_stat_overflow_q``            an OR of the cores, before
                                (``udc_core_port``), from           ``irq_status_q`` (``udc_stat``)
                                ``rc_stat_overflow`` (``udc_rc``)
``core_stat_group_valid``  out  ``ec_stat_valid`` (``udc_ec``)      ``group_valid_q1`` (``udc_stat``)
``core_stat_group``        out  ``ec_stat_group`` (``udc_ec``)      ``group_q1`` (``udc_stat``), loaded
                                                                    on the event valid
``core_pkt_data``          out  ``offer_q`` (``udc_rbuf_store``),   ``lanes_q`` (``udc_pkt``), through
                                16 bytes                            the take's byte select, the column
                                                                    select and the header select
``core_pkt_count``         out  ``offer_count_q`` (``udc_rbuf``)    ``count_q`` (``udc_pkt``), loaded
                                                                    when it differs
``pkt_core_take``          in   ``take_q`` (``udc_pkt``)            the due count, window count, read
                                                                    pointer and offer registers of the
                                                                    rate buffer, through a decode of
                                                                    the take and a one-hot select, and
                                                                    the enables of the ring's write
                                                                    pointer and the pending count
=========================  ===  ==================================  ==================================

Two rows keep more than one level. The offered bytes pass three selects in
the packetizer before its lane register, and the take is decoded before it
selects among the values formed for every take from 0 to 8. Both meet their
unit's margin (`Rate buffer`_, `Packetizer`_), and the wire between the units
is timed only in the top's synthesis, which has no wires.

The set copy loads on the strobe, and the strobe is delayed with it, so every
unit of the core loads its own per-set registers in the first cycle the new set
shows on ``cfg_sets_q``. The group register adds ``CoreInLatency`` (1) cycle to
the output timeline, which is counted in the `Timing budget`_. The group
register and the stop register each add a cycle to the rate buffer's flight
window (see `Rate buffer`_). The two registered events reach ``IRQ_STATUS`` a
cycle later than before.

Unit contracts
--------------

Line store
~~~~~~~~~~

``udc_lbuf`` sees the group stream. ``LbufLatency`` (2) cycles after each group
it presents ``lbuf_pred_above``, the seven reconstructed pixels of the line
above at positions ``i - 2`` to ``i + 4`` clamped to the line, with
``lbuf_pred_above_valid``. On a first line the window is don't-care, and on the
first groups after reset it is taken from queue words that no fetch has
written, which reset clears to zero. pred writes
back every group's reconstruction with ``pred_lbuf_wr_valid``,
``pred_lbuf_wr_tag`` and ``pred_lbuf_wr_pix``, no earlier than the loop exit and
no later than ``L - 8`` cycles after the group was issued. Real pixels only are
stored.

Each component has its own lane (``udc_lbuf_lane``), a 256 x 52-bit RAM of
4-sample words, because the macros have no write mask and a group writes only
the components it codes (``pred_lbuf_wr_comp``). A chroma lane of a subsampled
format is indexed by chroma position and gives the window ``3u - 2`` to
``3u + 4`` clamped to ``[0, L/2 - 1]``. A 4:2:0 lane skips the lines that do
not carry its component, so it holds the nearest earlier line that did. A
chroma window reaches further ahead than a luma window, so a chroma lane also
fetches the word still being written and keeps it current as writes arrive,
which keeps short lines within the write-back deadline.
When a chroma line is ``12n + 6`` samples long, its last unit spills two
samples into a word of their own, which is written two cycles after the word
before it, so no two write-backs fall in consecutive cycles.

The line store keeps its own copy of the slice width, chroma format and group
count of each set, loaded on ``cfg_sets_load``, and derives the lane geometry
in the cycle after: samples and words in a line, the index of the last unit
and the samples in it. The group and write-back logic reads the geometry
registers and never ``cfg_sets``.

Each window is placed from the unit index alone. It starts two positions
before the unit, and units advance three positions over words of four, so the
slot of the window start in the lowest queue word repeats every four units.
Only the first unit of a line clamps at the start, and only the last unit, or
the unit before it when the last unit has a single sample, clamps at the end.
In the group's cycle the line store registers a short pick code for luma and
for chroma (first unit, unit modulo four, clamp, last position) with the
number of words the queue drops. The seven one-hot selects are decoded from
the code in the next cycle, in front of the window select. The group tag
passes a compare with the last units and a few gates before these flops, and
the window still leaves ``LbufLatency`` cycles after the group.

Predictor and rate controller
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

pred asks for the QP of each group with ``pred_rc_qp_req_valid``, the group's
tag and its flatness flag. ``udc_rc`` answers with ``rc_pred_qp`` exactly
``RcQpLatency`` (2) cycles later. Requests come in group order. pred reports
the size of every group (``pred_rc_size_valid``, ``pred_rc_size``, tag) at the
loop exit, at least one cycle before the QP request of the group three later.
``udc_rc`` answers each size with the stuffing count ``rc_ec_stuff`` exactly
``RcStuffLatency`` (1) cycle later, and raises ``rc_stat_overflow`` if ``C(n)``
ever passes ``cap(n)``.

The rate controller keeps no copy of a set's plain fields. It reads them from
the slice core's port copy, which holds each set from its load strobe to the
next, and ``udc_rc_set`` registers per set only what it forms and derives
from them:

=================  ===========================================  ==============
Register           Contents                                     Loads
=================  ===========================================  ==============
``formed_q``       QP table clamped to ``QPmax``, start flags,  on the strobe
                   ``Z(-1)``, a line's chroma floor and the
                   budgets before the floors
``derived_q``      first-line table, ``E(-1)``, line steps and  1 cycle later
                   the slice-start credit
=================  ===========================================  ==============

The formed values load from the port copy on the strobe, and the derived
values load from the formed values a cycle later, on the strobe delayed in a
flop. The derived values are therefore current ``SetLoadCycles`` (2) cycles
after the strobe. The strobe comes a cycle after the port copy is written, and
a request of the set may come ``CfgSettleCycles`` (4) cycles after that
write, so ``SetLoadCycles`` must stay below ``CfgSettleCycles`` and one cycle
is spare. The checker asserts that no request comes within ``SetLoadCycles``
cycles of its set's strobe, beside the settle bound itself.

Reconstruction loop
~~~~~~~~~~~~~~~~~~~

Inside pred a group enters the loop ``PredEntryLatency`` (4) cycles after it
arrives, with its QP, line-above window, BP decision and history candidate. The
loop closes in 3 cycles: prediction of all three pixels, quantization,
reconstruction and clamp, the P-mode size, the mode choice and the select of
the reconstructed pixels. A group that starts a line takes nothing from the
group in the loop before it.

For a subsampled chroma unit the loop takes the last sample of the previous
unit of the component as its left neighbour. A group that does not code a
component passes its left neighbour through, so the next unit finds it one or
two groups back. Two per-component flags from the front end select the
line-start value (``front_loop_left_first``, needed for the first Cr unit in
group 1) and ``P = a`` on a line that is a first line for the component
(``front_loop_left_only``). ``pred_lbuf_wr_comp`` marks the coded units.

Block prediction
~~~~~~~~~~~~~~~~

``udc_pred_bp`` sees the group stream and the line-above window and gives the
front end the decision for each group ``BpDecLatency`` (1) cycle after the
group, from a register. It keeps 35 source pixels of the line in flops (the
group and the 32 before it). Over the three cycles after group ``n - 2``
arrives it pushes one of its pixels per cycle into the source history and
compares the whole group with that history for ten vectors at a time. The
nine differences of each vector, each a ones' complement and a sign so that
``D = ones + sign`` needs no incrementer, are formed from the next values of
the group register and the history and registered under the enables of both,
so the register always holds the differences of the current step. This keeps
the subtractors off the SAD path. In the next cycle the SAD is summed from
them with carry-save adders and one carry-propagate adder, and the largest
difference of each component is taken beside it. The running minimum keeps two
candidates ordered by SAD and then by vector, and the three largest differences
travel with each of them.

The MAP residuals of group ``n - 2`` are formed from the window in the last step
and registered. The QP of group ``n - 2``
(``rc_bp_qp``, 3 cycles after the group) arrives in that step and is turned into
the estimate terms of each component: ``h(c)``, a mask of the bits at and above
``s(c)``, and a constant. With ``lead`` the leading one of ``D + h(c)``, a MAP
unit's estimate is ``3 lead + m + 6 - 3 s(c)``. A BP unit is coded against a
predicted size of 0, so its prefix grows with its width, and its estimate is
``4 lead + m + 8 - 4 s(c)``, plus 1 in luma. A unit whose ``D + h(c)`` has no
bit at or above ``s(c)`` takes ``max(5, m)``. This needs one adder and a
priority encoder per unit and no shifter. The adder is 14 bits wide, because
``D + h(c)`` reaches ``2^13 - 1 + 2^11`` on a 13-bit chroma sample. A MAP unit
does not take the largest of its three differences. ``D + h(c)`` stays below
``2^14`` for every shift, so the OR of the three values of ``D + h(c)`` has the
leading one and the ``s(c)`` test of the largest, and the unit uses three
adders and an OR in place of the compares. ``Emap`` is registered in the cycle
after the last step.

In the next cycle both candidates are estimated with 12 mode bits for a new
vector and with 5 for a running one while their SADs are compared. The run
test ``E(Dbp, 7) <= Emap + 2`` is the same as ``E(Dbp, 5) <= Emap``, because
a luma unit of 7 mode bits never falls to the 5-bit minimum, so the margin
costs no adder. Three flops carry the previous decision of the line: the win
(``won_q``), the best vector (``won_code_q``) and ``on_q``, which is set when
that decision gave BP. A candidate continues a run when ``on_q`` is set and its
vector equals ``won_code_q``, and that picks its estimate against ``Emap``. The
better candidate's win gives BP when ``on_q`` is set or when ``won_q`` is set
with the same vector, which is the entry after two wins. The three flops change
only when a decision is stored, whatever mode group ``n`` is then coded in.
They need no clear at a line start, because group 0 has no allowed vector, and
its decision clears the win and ``on_q``.

The decision, ``use_bp`` and the vector, is stored in one of two slots by group
parity. Group ``n`` arrives at least 6 cycles after group ``n - 2`` and reads
its slot. ``use_bp`` is low without ``bp_en``, outside 4:4:4 and for
``k < 2``. The loop decides the ``10 111`` repeat, because only groups coded in
BP mode set the line's last vector.

The decision does not see the group's own QP, which arrives only at the loop
entry. The loop registers ``QP >= BpMinQp`` (6) from the rate controller's
answer (``rc_loop_qp``), beside the entry registers of the same group. Below
it the loop drops ``use_bp``, restores the ``P = a`` flag of MAP, and a mux
after the left select takes the last pixel of the previous group as the left
neighbour, in place of the BP reference the front end selected. That mux is
the only addition to the loop's first cycle. The same registered flag clears the
predicted size of a BP group's units (``pse = 0``) beside the line-start clear.

The unit is two parts, so that each can be laid out on its own. The search
part (``udc_pred_bp_search``) holds the group register, the step control, the
source history, the differences and costs of the vectors and the running
minimum. The decision part (``udc_pred_bp_decide``) holds the window, the MAP
residuals, the estimate terms, the decision with its run flops, the parity
slots and the output register. ``udc_pred_bp`` only connects them, and its
flops and paths are those of the single module it replaces. Both parts take
the group port and each decodes the group's set from it. Shared widths, the
cost types and the compressor are in ``udc_pred_bp_pkg``. Every signal from
the search to the decision leaves a flop, and none goes the other way:

=================================  =====  =================  ==========================================
Signal                             Width  Source flop        Destination
=================================  =====  =================  ==========================================
``search_decide_cand_q3``          126    ``cand_q3``        candidate estimates, ``won_q``, ``slot_q``
``search_decide_pix_q1``           117    ``pix_q1``         MAP residuals
``search_decide_hist_left_q``      39     ``hist_q[2]``      MAP residuals
``search_decide_first_line_q1``    1      ``first_line_q1``  MAP residuals
``search_decide_ycbcr_q1``         1      ``ycbcr_q1``       estimate terms
``search_decide_any_allowed_q1``   1      ``allowed_q1[0]``  ``any_allowed_q4``
``search_decide_parity_q1``        1      ``parity_q1``      ``parity_q4``
``search_decide_last_step_q``      1      ``step_q[2]``      enable of ``map_diff_q4``
``search_decide_last_min_step_q``  1      ``min_step_q[2]``  ``map_bits_q5``, ``done_q5``
=================================  =====  =================  ==========================================

``make synth TOP=<module>`` gives 27,921 cells for the search part and 9,077
for the decision part. The decision part's worst path (+326 ps) starts at
``search_decide_cand_q3``, which its own run times from the unit's input delay
in place of the clock-to-output delay of ``cand_q3``. Each part is laid out
on its own (see Layout in the verification note).

Index colour history
~~~~~~~~~~~~~~~~~~~~

``udc_ich`` holds the 32 entries in flops and presents ``ich_pred_cand`` in the
cycle of the group's loop entry. Its inputs are the group stream, the window,
the QP (``rc_pred_qp``, 3 cycles after the group) and the reconstruction of
every group at the loop exit (``pred_lbuf_wr_*``, 7 cycles after the group).

The unit is a wrapper of four parts, each of which can be synthesized and
laid out on its own:

==================  ========================================================
Module              Contents
==================  ========================================================
``udc_ich_match``   per-set registers, group pipeline, comparators of
                    entries 0 to 24, their result slots and copy, update
                    strobes to the store
``udc_ich_window``  comparators of entries 25 to 31, shared with the window
                    of slot 2, window comparators of slots 0 and 1, their
                    result slots and copy
``udc_ich_select``  QP compare, lowest accepted index, colour select and
                    output register
``udc_ich_store``   history register, pending queue and move-to-front update
==================  ========================================================

Every signal between the parts leaves a flop, except the two strobes to the
store, which are decoded from the group port and the stage registers:

=========================  ==============  ==========================================
Signals                    From, to        Contents
=========================  ==============  ==========================================
``store_match_*_q``        store, match    colour and valid of entries 0 to 24
``store_window_*_q``       store, window   colour and valid of entries 25 to 31
``match_store_clear_d``    match, store    clear the history
``match_store_apply_d``    match, store    apply the oldest pending reconstruction
``match_window_*``         match, window   stage 1 and 2 registers, per-set ``wide``, staged lookup registers
``match_select_*_q3``      match, select   valid, enable, ``last_pix``, slots and
                                           copy of entries 0 to 24
``window_select_*_q3``     window, select  slots and copy of entries 25 to 31
=========================  ==============  ==========================================

The comparators dominate the unit, so they are divided between the match and
window parts by entry. The window part decodes the lookup order itself from the
group port and the match's stage registers, which costs a few gates and keeps
the signals between the two registered. Both parts decode it with the same
function (``lookup_decode`` in ``udc_ich_pkg``), so they write the same
result slot. ``make synth TOP=<module>`` gives 25,880 cells for the match
part, 20,182 for the window part and 6,466 for the select, so each part is
small enough to be laid out at full size, and each is laid out on its own
(see Layout in the verification note).

=====  ================================================================
Cycle  Work
=====  ================================================================
0      the group arrives, pixel 0 against the 32 entries: per entry the
       smallest QP that accepts it
1-2    pixels 1 and 2, one real pixel a cycle
2      the window arrives, all 3 pixels against its 7 entries in parallel
3      QP compare of the slots, lowest accepted index, colour select,
       ``hit`` gated by ``ich_en`` and 4:4:4
4      candidate at loop entry
7      reconstruction into the pending queue
=====  ================================================================

Updates are applied late so that the history register holds exactly
``H(n - 4)`` while group ``n`` looks up. A reconstruction waits in a queue of
depth 3 and is applied, in one cycle and in the specification's order, at the
last lookup of the group three later. A slice's first group sees an empty
history and clears it, and the queue is flushed when the next slice's first
reconstruction arrives. This relies on the front end's cadence: group
``n - 3`` at least 7 cycles and group ``n - 4`` at least 10 cycles before
group ``n``. A group with one real pixel applies the update in the cycle it
arrives, so it needs group ``n - 3`` at least 8 cycles earlier. That holds
because short groups only end lines, which are at least 16 pixels long, so
the three groups before a short one are full. The checker asserts all three
spans.

Pixel ``p`` of a group is compared in cycle ``p``, pixel 0 straight from the
group port and the others from the stage registers:

- Every lookup is done by cycle 2, so the select in cycle 3 reads only slot
  flops and the QP. The path from the history to the candidate register is
  broken at the slots, and the match part's longest path runs from the group
  port through one comparator into a slot.
- The select finds the lowest accepted index of each slot with a tree of pairs,
  in which the lower half wins when it holds an accepted entry, so the path
  from the QP to the candidate register has log depth.
- The history moves at the end of a group's last lookup, and the first group
  of the next line can follow a short last group within two cycles, so the
  select reads the colours from copies taken at the last lookup. Off the first
  line the copy of entries 25 to 31 holds the window instead.
- ``wide`` and the enable come from per-set registers of the match part, so
  the comparators start from local flops and not from the core's port copy of
  the sets. The registers of set ``s`` load when ``cfg_sets_load[s]`` is high,
  in the cycle after the slice core's copy of the set is written, and a set
  settles ``CfgSettleCycles`` before its first group.
- Luma never exceeds ``InSampleW`` bits, so its top bit is cleared where a
  colour enters the unit and synthesis drops it from the history, the queue,
  the comparators and the select. The match and window parts clear it again on
  the history they receive, so that they need no constant from the store when
  synthesized alone.

The control state of the unit is reset. The stage 1 and 2 registers keep
their control fields in one packed struct (``udc_ich_stage_t``), which resets
to an idle group:

===============  ===========  ==============================================
Field            Reset value  Steers
===============  ===========  ==============================================
``slice_first``  1            history clear, lookup count, stage 3 enable
``first_line``   1            window compare in the window part
``last_pix``     0            serve order, result slot, select slot map
``enable``       0            stage 3 enable
``wide``         0            shift per component in the comparators
===============  ===========  ==============================================

The valids, the stage 3 enable and ``last_pix``, the lookup count, the set
registers, the pending count and distinct counts, the history valid bits and
the candidate's ``hit`` are reset as well. Pixels, result slots, colour
copies and the colours of the queue and the history are not. They are read
only under a valid or valid bit that is reset, so their value before the
first write is never used.

Entropy coder
~~~~~~~~~~~~~

pred hands every coded group (``udc_cgroup_t``) to ``udc_ec`` at the loop exit
with ``pred_ec_group_valid``. Two groups can arrive one cycle apart at a line
change. ec forms the bits of each substream, appends stuffing to substream 0
and packs each substream into 16-bit words, earliest bit in bit 15.
Subsampled chroma units are padded to 10 bits. In 4:2:0 substream 1 can take
up to 98 bits in one group; words beyond four in a cycle wait one cycle, and
the lengths go with the last word. A substream closes at its own last unit of
the slice. It sends
``ec_smux_count[s]`` (0 to 4) words of substream ``s`` per cycle, then the
group's lengths (``udc_glen_t``, ``ec_smux_len_valid``) no earlier than the cycle
of the last word that the group completed. After a slice's last group it pads
the open word of each active substream with zeros and starts the next slice on
a new word. ``ec_smux_word_last[s]`` marks the word holding the last bit of
the substream in the slice, which is the last word sent for ``s`` in that
cycle. A slice that ends on a word boundary sends no extra zero word, and a
cycle never carries words of two slices. The group's lengths can follow a
substream's padded word by a cycle, while another substream's last word waits
in its carry. It reports ``udc_gstat_t`` to ``udc_stat`` for
every group, with its lengths.

The lengths leave 3 cycles after the loop exit, or 4 when some of the group's
words wait in a packer's carry. The packers take no group while a carry is
pending, so a group that follows a carried group by one cycle waits a cycle in
front of them, and its lengths leave 4 or 5 cycles after its exit. A carry
that one cycle later meets a group comes only from a slice's last group with
one real pixel, whose substream 0 (luma and stuffing) ends 65 to 79 bits past
the open word's start. The waiting group is then the next slice's first group.
Stage 2 loads from stage 1 without looking at the wait. This is safe because
the waiting group holds the next group back by 3 cycles, so stage 1 is empty
while it waits.

Substream multiplexer
~~~~~~~~~~~~~~~~~~~~~

``udc_smux`` keeps one balance FIFO per substream and the queue of group
lengths, and runs the decoder request rule of the specification ``M`` groups
behind ec, all remaining steps of a slice as soon as its last lengths arrive.
Words taken beyond a substream's last word of the slice are zero. It sends up
to 4 words per cycle (``smux_rbuf_count``, ``smux_rbuf_words``, word 0 first),
4 cycles after the lengths that trigger a step,
and flags the last word of a slice (``smux_rbuf_slice_last``). 4 words a cycle
keep up with the largest group, so a request step never falls behind.

The request engine takes ``M``, ``maxSe``, the active substream mask and the
word count of the first step from per-set registers. Each balance FIFO sits in
a 128 x 64 RAM and reads rows ahead into a 16-word window of flops. The
following points keep the unit small.

- A fetched row is rotated once, so a window slot always takes the word of its
  own position modulo 4.
- The plan is made on the window counts and pops the words in the same cycle.
  The popped words stay in their slots for one more cycle, because a fetch
  lands only behind the words in the window, and the lanes are selected from
  there. No copy of the FIFO heads is kept.
- A slice-last word matters only once it is inside the window, so its offset
  is compared in window bits.
- The step queue keeps its two oldest steps in flops. The rest sit in even and
  odd banks, so the two steps behind them are read with one 16-way select
  each, and a partly served step is written back to the flops only.

The path from the two oldest steps through the plan into the FIFO read
pointers is the longest in the unit, and two measures keep it short.

- Run sizes and run ends are thermometer codes saturated at 5, so the run
  sums are and-or merges and every lane compare is one bit. The head and next
  valid flags of the step queue come from flops formed for every pop count.
- The plan flags the pop that takes a slice-last word, so each FIFO's
  slice-end registers see one late select. Each FIFO forms its read pointer,
  window pointer and push position for every count from its flops, and the
  decoded count selects one of them at the end of the cycle.

A step holds at most 8 words per substream, because a length has 7 bits. The
checker asserts this bound on the two oldest steps.

Rate buffer
~~~~~~~~~~~

``udc_rbuf`` stores the words in SRAM and appends zero fill after the last word
of a slice up to ``SB`` bits. It counts slots from the group tags of pred's loop
exit delayed by ``RbufSlotDelay`` (16) cycles, and idle slots (3 cycles with no
slot) while a finished slice owes bits. It offers the packetizer the next 16
bytes of the column stream and a count of the bytes from the first of them
that are due and present, and the packetizer returns its take. A slot shows in
``rbuf_pkt_count`` 20 cycles after its group's loop exit. It asserts
``rbuf_ife_stop`` when the stored bits, less those written but not yet due,
pass the lag budget of ``lag + Bint + 64`` bits, or when 30 of its 32 slice
records are in use, and pulses ``rbuf_stat_underflow`` in the first cycle of
that stop. The stop is registered here and again in ``udc_top``, so it reaches
the front end two cycles after the decision.

The cores sit apart from the packetizer on the chip, so every signal between
them leaves a flop and reaches a flop on the other side through at most one
compare or mux level:

=========================  ===========  ==========================================
Signal                     Width        Contents
=========================  ===========  ==========================================
``rbuf_pkt_data``          16 bytes     stream bytes from the read pointer, first
                                        byte in bits 7:0, from the offer register
``rbuf_pkt_count``         0 to 24      bytes from the read pointer that are due
                                        and present, at most ``OfferCap`` (24)
``pkt_rbuf_take``          0 to 8       bytes the packetizer took in the cycle
                                        before, from its take register
``rbuf_ife_stop``          1 bit        stop, from ``stop_q``
``rbuf_stat_underflow``    1 bit        first cycle of a stop for the budget or
                                        the records, from ``underflow_q``
=========================  ===========  ==========================================

The offer register and the count register are loaded from the next values of
the ring and the counts, so they show the state of their own cycle, as the
combinational offer they replaced did. The take selects among values formed
for every take from 0 to 8, as a one-hot AND-OR, in the due count, the
window count, the read pointer and both offer registers. Elsewhere it only
joins the enables of the ring's write pointer and the count of bytes not yet
due, whose values it does not change.

The takes reach the rate buffer a cycle after the packetizer decides them.
The stop rule reads the bits in the SRAM and the bits written but not yet due.
A fetch out of the SRAM waits for room in the ring, which a take opens a cycle
later than before, so while a backlog drains the SRAM empties a cycle later.
During a link stall no take is made, and the ring, 24 bytes larger than
before, keeps 192 more due bits out of the SRAM, which more than covers that
cycle. The lag budget and its rule stay as they are, and the measured stall
without ``UNDERFLOW`` grew by 13 to 19 cycles.

The bytes on offer come from a ring of 64 bytes in eight rows of 8. A fetch of
up to 8 bytes from the SRAM is rotated to its lanes and written at the write
pointer, so no byte moves once it is written. A fetch starts while the ring
and the two fetches in flight hold at most 56 bytes. The offer register reads
24 bytes from the four rows under the read pointer and keeps the 16 that
start after the take. The ring is larger than the 40 bytes it had with a
combinational offer, because it must hold ``OfferCap`` due bytes while the
fetches that refill it and the takes not yet seen are in flight, and the
checker asserts that it always does (``due_offered_a``).

The schedule follows the due terms with two rate sequencers. One serves the
oldest slice that is not yet fully due. The spare serves the oldest slice after
it that is not fully due either, from that slice's first slot. When the last
term of the spare's slice falls due, the spare counts the whole slice as due
and moves to the following slice in the same cycle. In the cycle the oldest
slice ends, the slices the spare finished become due at once and the spare's
slice takes over every term the spare has summed. The due count then never
lags the terms that are due:

* A cycle carries at most one slot, so a slice's due target rises by at most
  one term per cycle.
* The oldest slice takes one term per cycle, or the rest of a line at once
  when its target has reached the line end.
* A slice's first term falls due at least one slot after the last term of the
  slice before it in the same set, because both wait ``Drb`` slots. The spare
  therefore starts every slice while its target is zero and then takes one
  term per cycle, line ends and the last term included.
* The slices behind the oldest one share a set. A later slice of the oldest
  slice's own frame has at least ``8G`` groups, more than ``Drb``, so the
  oldest slice is fully due before that slice ends and before any slice of the
  newer set starts. Slices of one set fall due in order, so at most one of
  them is partly due.

Slices behind the oldest one fall due early only after a change to a set with
a smaller ``Drb``. The front end's start hold makes this rare, and the
substream multiplexer's unit bench, which has no start hold, reaches a spare
that finishes a slice and moves on (``mux_sets``). The checker asserts that
neither sequencer is ever more than the current step behind
(``head_keeps_up_a``, ``spare_keeps_up_a``, ``lead_covers_due_a``) and that the
spare only moves on within one set (``spare_same_set_a``).

The record lookups are kept off the longest paths. The schedule holds the set,
the finished flag and the last slot of the oldest slice's record and of the
spare's record in flops, and loads them each cycle with the records they will
name next, this cycle's record writes included. The store holds the ends of
the current and the next slice as distances from the fetch position and lowers
both by the bytes of every fetch, so the segment sizes of a fetch start from
flops. Neither adds a cycle to the schedule or to the offer.

At a set change the previous frame's bytes can still be stored while a slice
of the new set is written, and their backlog alone may exceed the new set's lag
budget. The input is then held, without ``UNDERFLOW``, when the stored bits and
what the groups in flight can still write would pass ``Rphys``. Each group in
flight can still cause one request step of the mux, and the mux holds the
steps of the last ``M`` groups. The hold therefore budgets ``M + 10`` groups of
``A x maxSe`` bits plus stuffing up to the rate, and the zero padding of a slice
end. The 10 follow from the pipeline:

=================================================================  ======
Path                                                               Cycles
=================================================================  ======
stop decision to the front end's issue gate (``RbufStopLatency``)  2
issue to the core's units (``CoreInLatency``)                      1
units to loop exit (``PredEntryLatency + PredLoopCycles``)         7
loop exit to lengths at the mux (``EcLenLatency``, ec)             3
a carry, and a wait behind one (``EcCarryCycles`` each)            0 to 2
lengths to words at the rate buffer (``MuxStepLatency``, smux)     4
words to the stored count                                          1
=================================================================  ======

A group counts against the decision of cycle ``t`` when it is issued by
``t + 2`` and its words reach the stored count after ``t``. For a group that
does not wait its issue falls in a window of 19 cycles (``FlightWindow``), and
for a group that waits behind a carry in a window of 20 cycles
(``FlightWaitWindow``). Under the front end's cadence a group holds the next
one back for as many cycles as it has real pixels, and a line has at least 16
pixels, so two short line-end groups are at least five full groups apart. Two
short gaps and five full ones span 17 cycles, and a third short gap needs 16
cycles more, so a window of 19 or 20 cycles holds at most 8 issues. This holds
wherever the waiting group sits in its window.

``FlightIssued`` (8) is computed in ``udc_pkg`` by ``udc_flight_issues``, which
packs the gaps of the densest line into the longer window. We add one group for
the first request step of a slice that starts in the window and one spare,
which gives 10.

The rate buffer's checker counts loop exits in every window of 19 cycles and
asserts at most 8 (``flight_bound_a``). The loop exit follows the issue by a
fixed 8 cycles, so the count equals the issues of a window 8 cycles earlier.
The entropy coder's checker counts the groups in flight directly, from each
group's loop exit to its lengths plus the smux and store cycles of the table,
so the count follows the coder's real latency, the wait included. It asserts
at most 8 (``flight_a``), that only a slice's first group waits
(``wait_slice_first_a``), and that a waiting group is taken unchanged in the
next cycle (``wait_kept_a``). The smux latency and the store cycle are taken
from the table and are not checked by these assertions. A window of 20 cycles
can no longer hold more issues than the budget.

Packetizer
~~~~~~~~~~

``udc_pkt`` starts the header of each frame in the cycle the previous frame's
last beat is formed, then sends for every picture line the chunks of columns 0
to ``m - 1`` in order, taking bytes from the columns' rate buffers. A beat
leaves when it is full or ends its packet. It pulses ``pkt_cfg_frame_done`` and
``pkt_stat_frame_done`` after each frame's last beat.

The take is registered as it leaves (``take_q``), and each column's count is
registered as it arrives (``count_q``). A count seen here was formed before
the rate buffer saw the takes of the last two cycles, and the offered bytes
before it saw the take of the last cycle. The packetizer keeps both takes
(``take_q``, ``take_prev_q``) and works from its view of each column:

* the bytes it can take are ``count_q - take_q - take_prev_q``;
* the bytes of a beat start ``take_q`` bytes into ``rbuf_pkt_data``, which a
  byte select of the column's offer forms in the cycle the beat is taken.

Two takes of up to 8 bytes are unseen in the count, so the count runs to 24
bytes and the view still holds a full beat whenever 24 or more bytes are due,
and one take is unseen in the bytes, so 16 bytes cover it. A column can then
give a beat every cycle, which 4 columns at 12 bpp need in about 75% of the
cycles. The view is the count of the previous design one cycle later, so the
beats are formed as before and every line beat, and every header that follows
a frame's last beat, leaves one cycle later. A header that starts with the
packetizer idle is not moved.

The checker asserts that the takes in flight never exceed the count they were
taken from (``view_in_range_a``), that a take fits the view
(``take_le_view_a``) and that the line bytes taken equal those sent at each
frame end and lead them by at most the beats held in between
(``taken_equals_sent_a``, ``taken_leads_sent_a``). The rate buffer's checker
asserts that every take finds its bytes due and present there
(``take_le_due_a``). Reset clears the takes, the counts and the offers
together, because the packetizer and the cores share ``rst_n``.

The packetizer keeps its own copy of each set's header and line fields. The
copy is loaded when ``cfg_pkt_frame_valid`` binds a frame to the set, which is
the first cycle the set shows on ``cfg_sets``, and the set does not change
until that frame is done. The header and the line counts are built from the
copy only. The bind enters the frame queue one cycle later, so a frame starts
at least one cycle after its copy is current, and the checker asserts this
margin (``copy_margin_a``).

Status
~~~~~~

``udc_stat`` keeps the sticky interrupt bits, per-frame bit counts and the QP
histogram. Group events carry ``set_id`` and are summed per active set, and the
sums move to the visible registers when the set's frame is done.

The events of all four cores are registered once and added to the set
accumulators in the next cycle. A frame done takes two cycles to reach the
copy, so the events of the cycle before it are already in the accumulators,
and the events of the copy cycle start the set's next frame. ``FRAME_DONE`` is
set in the cycle the frame registers change, 3 cycles after
``pkt_stat_frame_done``.

The 46 histogram bins each add a count of 0 to 4 with a ripple carry. The
adder map would build a Kogge-Stone tree per bin, and the 27-bit ripple
fits the period with room. A shared incrementer cannot replace them, because
four cores report up to 4/3 groups per cycle on average, and a bin cannot wait
for its turn without delaying the frame copy.

RAM wrappers
~~~~~~~~~~~~

``udc_ram_sp`` and ``udc_ram_1r1w`` keep arrays of up to 4,096 bits in flops
and tile larger ones from the platform's macros. ``udc_ram_pkg`` holds the
single-port and register file tables, with areas that include a 2 um halo on
every side, and one search picks the cheapest tiling for either table. The
lowest table index wins a tie. The layout flow keeps 5 um on the pin edges
instead, which the tables do not include. Costed with that halo from the
macros' sizes, the four arrays below still pick the same macros. The macros are used
only in a build with ``UDC_ASAP7_MACROS`` defined (the second pass of ``make
elab``, ``make synth`` and ``make pnr``), and simulation keeps every array in
flops. Every wrapper instance of the design is above 4,096 bits, so each of
them maps to macros:

=====================  ==========  =========  =====  ==========================
Array                  Wrapper     Size       Count  Macros of one array
=====================  ==========  =========  =====  ==========================
deal buffer            1r1w        256 x 156  4      6 ``fakeregfile_128x64``
line store lane        sp          256 x 52   12     2 ``fakeram7_128x64``
balance FIFO           1r1w        128 x 64   12     1 ``fakeregfile_128x64``
rate buffer bank       1r1w        256 x 64   8      2 ``fakeregfile_128x64``
=====================  ==========  =========  =====  ==========================

The count is for the whole block: one deal buffer per column, three lanes,
three FIFOs and two banks (even and odd rows) per slice core. A line store
lane holds one component of a 1,024-pixel line in words of four 13-bit
samples, and a rate buffer holds ``Rphys`` bits in 8-byte rows.

Timing budget
-------------

The output timeline is set by the path from the input port through the loop
exit and the drain slot delay to the port. The entropy coder and the
multiplexer (3 to 5 and 4 cycles) and the write into the rate buffer run
beside the slot delay, because the words a slot makes due were requested at
least one group earlier.

=========================================  ===============================
Stage                                      Cycles
=========================================  ===============================
input register and colour transform        2
deal buffer write to group issue           3, plus up to 5 pixels for a
                                           subsampled Cb unit
slice core port register                   ``CoreInLatency`` (1)
pred front end to loop entry               ``PredEntryLatency`` (4)
loop                                       3
drain slot delay                           ``RbufSlotDelay`` (16)
slot to ``rbuf_pkt_count``                 4
packetizer, count register and output      3, plus the wait for the rest
register included                          of the beat
=========================================  ===============================

The fixed stages add up to 36 cycles. With the waits they must stay within
``Cpipe`` (56), which enters the latency ``D``. A subsampled Cb unit waits at
most 5 pixels. A beat leaves once all its bytes are due, so the last byte of a
group waits for at most 63 more bits of rate, which is 4 slots (12 cycles) at
the smallest per-group rate of 16 bits (6 bpp at a slice width of 16). The
stages and both waits add up to 53 cycles, 3 under ``Cpipe``. The port
register of the slice core and the packetizer's count register each took one
cycle of this margin, so ``Cpipe`` and every derived value are unchanged. The
latency tests check every group's deadline at the ports.

Error handling
--------------

Every error reaches ``udc_stat`` as a one-cycle event and is kept there in a
sticky bit of ``IRQ_STATUS``. The block keeps running after each of them, and
every slice keeps its size.

==================  ===========================  ==============================================
Bit                 Event                        Raised and handled
==================  ===========================  ==============================================
``FRAMING``         ``ife_stat_framing``         ``tlast`` off the line end (the start beat
                                                 included), ``tuser`` inside a frame, or a beat
                                                 without ``tuser`` after the last line. The front
                                                 end then deals padding beats at its admission
                                                 rate until the frame is complete, accepting and
                                                 dropping other beats. A ``tuser`` beat waits.
``UNDERFLOW``       ``rbuf_stat_underflow``      first cycle of a rate buffer stop for the lag
                                                 budget or the slice records, see `Rate buffer`_
``OVERFLOW``        ``rc_stat_overflow``         ``C(n)`` passes ``cap(n)`` at a size report.
                                                 Coding goes on unchanged.
``CFG_ERROR``       ``cfg_stat_error``           derivation ends with a status code other than
                                                 0. The ready set is kept.
==================  ===========================  ==============================================

A start of frame under a disabled set or with no valid set is not an error.
The front end accepts and drops the frame's beats, and nothing is sent.

Hierarchy and observation points
--------------------------------

``udc_top`` instantiates ``u_rst_sync``, ``u_cfg``, ``u_ife``, ``u_pkt``,
``u_stat`` and the cores as ``g_core[c].u_core``. Each core instantiates
``u_lbuf``, ``u_ich``, ``u_pred`` (with ``u_bp``, ``u_front`` and ``u_loop``),
``u_rc``, ``u_ec``, ``u_smux`` and ``u_rbuf``. The units below them are:

==================  ===========================================================
Unit                Submodules
==================  ===========================================================
``udc_cfg``         ``u_regs`` (``udc_cfg_regs``), ``u_derive``
                    (``udc_cfg_derive``)
``udc_ife``         ``u_csc`` (``udc_ife_csc``), ``gen_deal[c].u_deal``
                    (``udc_ife_deal``, with its ``udc_ram_1r1w``)
``udc_lbuf``        one ``u_lane`` (``udc_lbuf_lane``, with its ``udc_ram_sp``)
                    per component
``udc_ich``         ``u_match`` (``udc_ich_match``), ``u_window``
                    (``udc_ich_window``), ``u_select`` (``udc_ich_select``),
                    ``u_store`` (``udc_ich_store``); functions in
                    ``udc_ich_pkg``
``udc_pred_bp``     ``u_search`` (``udc_pred_bp_search``), ``u_decide``
                    (``udc_pred_bp_decide``); types and compressor in
                    ``udc_pred_bp_pkg``
``udc_rc``          ``u_set`` (``udc_rc_set``), one ``u_rate_cur`` per set and
                    ``u_rate_lag`` (``udc_rate_seq``); types in ``udc_rc_pkg``
``udc_ec``          one ``u_packer`` (``udc_ec_packer``) per substream
``udc_smux``        one ``u_fifo`` (``udc_smux_fifo``, with its ``udc_ram_1r1w``)
                    per substream
``udc_rbuf``        ``u_sched`` (``udc_rbuf_sched``, with two ``udc_rate_seq``),
                    ``u_store`` (``udc_rbuf_store``, two RAM banks)
==================  ===========================================================

The
testbench observes the reconstruction of every group at
``g_core[c].u_core.pred_lbuf_wr_valid``, ``pred_lbuf_wr_tag`` and
``pred_lbuf_wr_pix`` (all three pixels, including padding, with
``pred_lbuf_wr_comp`` marking the components a subsampled group codes), and the
coded group
at ``g_core[c].u_core.pred_ec_group_valid`` and ``pred_ec_group``. These names
are kept stable.
