Formal proofs of the control blocks
===================================

Function
--------

SymbiYosys proves the contracts of six small control blocks: the FIFO, the register slice
and the round-robin arbiter of the common cells (see :doc:`units/common`), the
pulse-and-acknowledge crossing, the channel scheduler and the AW arbiter (see
:doc:`units/sched`), and the landing buffer's slot accounting together with the channel
scheduler (``ut_lbuf_pool``, see :doc:`units/lbuf`). Every
proof is unbounded: PDR (``abc pdr``) or k-induction (``smtbmc yices``). Cover tasks show
that the boundary states the properties are about are reached from reset. Each property is
also written as concurrent SVA in the checker bound to the block, which runs in the Verilator
tests with assertions on; the tables below name that assertion, or say that the checker has
none.

Layout and conventions
----------------------

* ``dv/formal/<block>/<block>.sby``: the tasks of one block. ``pdr`` tasks prove the
  properties with PDR; ``kind`` tasks prove them by k-induction, with ``UT_FV_INDUCTION``
  defined, which adds the invariants (labels ``i_*``) that make the induction close; those
  invariants are proved as well. ``cover`` tasks reach every ``c_*`` cover from reset by BMC.
  A task prefix names the parameter set: ``d<DEPTH>`` for the FIFO, ``n<N>`` for the
  arbiter, ``lb`` (link-bringup) and ``cio`` (chiplet-io) for the scheduler.
* ``dv/formal/<block>/<block>_fv.sv``: the proof harness. The block's inputs are free
  inputs of the harness; the first cycle is a reset cycle, and reset may come again at any
  time. Reference state (counts of handshakes, a tracked entry, wait counters) is built from
  the ports only. Each property is one clocked expression (``assert property`` of a Boolean
  expression), the form that the formal front end accepts; labels start with ``a_``
  (property), ``i_`` (induction invariant), ``c_`` (cover) and ``m_`` (assumption).
* ``scripts/formal.py`` runs every task of every ``.sby`` file into ``build/formal/``, two
  at a time, then the deliberate test bugs below, and prints one line per task and
  ``formal: N passed, N failed``. A task passes only when sby exits 0 with status PASS; a
  failed, undecided or timed-out proof, an unreached cover or a tool error fails it. Run it
  from the repository root with ``python3 scripts/formal.py`` (``--no-bugs`` skips the
  deliberate bugs, block names select blocks).

Data order by a tracked entry
-----------------------------

For the FIFO and the register slice, no loss, no duplication and first-in first-out order
are proved with one tracked entry: a free input ``track_pick`` chooses any one accepted
write; the harness counts the entries written before it and not yet read. The properties
say that the tracked entry stays inside until it is read, and that it is the head, with its
own data, exactly when all entries written before it have been read. Since any write may be
the tracked one, this covers every entry.

ut_fifo
-------

Harness ``dv/formal/ut_fifo/ut_fifo_fv.sv`` (WIDTH 8); checker ``rtl/common/ut_fifo_chk.sv``.

.. list-table::
   :header-rows: 1
   :widths: 40 22 22

   * - Property
     - sby form
     - Concurrent SVA in the checker
   * - No overflow: a write into a full FIFO only with a read in the same cycle
     - ``a_no_overflow``
     - ``a_no_write_when_full``
   * - ``wr_ready`` is not full, or full with ``rd_ready``
     - ``a_wr_ready``
     - ``a_wr_ready``
   * - No underflow: no read while empty
     - ``a_no_underflow``
     - ``a_no_read_when_empty``
   * - ``rd_valid`` is high exactly when the level is not zero
     - ``a_rd_valid``
     - ``a_rd_valid``
   * - The level stays within 0 to DEPTH
     - ``a_level_range``
     - ``a_level_range``
   * - The level equals the writes minus the reads since the last reset or flush
     - ``a_level_ref``
     - ``a_level_model``
   * - Data order, no loss, no duplication (tracked entry, also across flush)
     - ``a_track_inside``, ``a_track_head``
     - ``a_data_order`` (queue model: every read returns the oldest unread write)

Covers: ``c_full_rd_wr`` (a write and a read while full), ``c_track_enter_full`` (the
tracked entry enters a full FIFO), ``c_track_leave_full`` (the tracked entry leaves a full
FIFO). Induction invariants: pointer range, write pointer = read pointer + count on the ring,
the tracked entry's register holds its data.

.. list-table::
   :header-rows: 1
   :widths: 18 30 14 12 10

   * - Task
     - Engine
     - Depth
     - Time (s)
     - Result
   * - d1_pdr, d2_pdr, d3_pdr, d4_pdr, d8_pdr
     - abc pdr
     - unbounded
     - 0.8, 1.0, 1.6, 2.4, 34.2
     - PASS
   * - d1_kind, d2_kind, d3_kind, d4_kind, d8_kind, d16_kind, d32_kind
     - smtbmc yices, k-induction
     - 8
     - 0.8 to 1.6 each
     - PASS
   * - d1_cover to d8_cover
     - smtbmc yices, BMC
     - 24
     - 0.9 to 1.0 each
     - PASS

The design instantiates the FIFO with DEPTH 3, the channel count (2 or 16), the landing
buffer's slot count (16 or 32) and the completion queue depths (4 to 16). k-induction proves
DEPTH 1 to 4, 8, 16 and 32, PDR DEPTH 1 to 4 and 8; other depths were not run.

ut_reg_slice
------------

Harness ``dv/formal/ut_reg_slice/ut_reg_slice_fv.sv`` (WIDTH 8); checker
``rtl/common/ut_reg_slice_chk.sv``.

.. list-table::
   :header-rows: 1
   :widths: 40 22 22

   * - Property
     - sby form
     - Concurrent SVA in the checker
   * - An offered output beat keeps ``out_valid`` until ``out_ready``
     - ``a_out_valid_held``
     - ``a_out_valid_held``
   * - ... and keeps ``out_data``
     - ``a_out_data_stable``
     - ``a_out_data_stable``
   * - ``in_ready`` is low only while the output register holds a beat
     - ``a_in_ready_low_only_held``
     - ``a_in_ready_low_only_held``
   * - Full throughput: ``in_ready`` is high in every cycle after one with ``out_ready``
     - ``a_in_ready_after_out_ready``
     - ``a_in_ready_after_out_ready``
   * - At most two beats inside
     - ``a_capacity``
     - ``a_capacity``
   * - ``out_valid`` is high exactly when an accepted beat is inside
     - ``a_out_valid_ref``
     - ``a_out_valid_model``
   * - Data order, no loss, no duplication (tracked beat)
     - ``a_track_inside``, ``a_track_head``
     - ``a_data_order``

Covers: ``c_full_stream`` (a beat leaves while two are inside), ``c_track_second`` (the
tracked beat leaves from the skid register).

.. list-table::
   :header-rows: 1
   :widths: 18 30 14 12 10

   * - Task
     - Engine
     - Depth
     - Time (s)
     - Result
   * - pdr
     - abc pdr
     - unbounded
     - 0.9
     - PASS
   * - kind
     - smtbmc yices, k-induction
     - 8
     - 0.8
     - PASS
   * - cover
     - smtbmc yices, BMC
     - 12
     - 0.7
     - PASS

ut_rr_arb
---------

Harness ``dv/formal/ut_rr_arb/ut_rr_arb_fv.sv``; checker ``rtl/common/ut_rr_arb_chk.sv``.

.. list-table::
   :header-rows: 1
   :widths: 40 22 22

   * - Property
     - sby form
     - Concurrent SVA in the checker
   * - The grant is one-hot or zero
     - ``a_grant_onehot0``
     - ``a_grant_onehot0``
   * - Only requesters are granted
     - ``a_grant_req``
     - ``a_grant_req``
   * - ``grant_valid`` is high exactly when a request is high, and then a grant is given
     - ``a_grant_valid``
     - ``a_grant_valid``
   * - ``grant_idx`` names the granted requester
     - ``a_grant_idx``
     - ``a_grant_idx``
   * - Fairness bound: a requester that holds its request sees at most N-1 advanced grants
       to others; the next advanced grant is its own
     - ``g_fair[i].a_fair``, ``g_fair[i].a_wait_bound``
     - ``g_fair[i].a_fair`` (the count never reaching N follows from it)

Cover: ``g_fair[i].c_wait_last`` (requester ``i`` has waited N-1 advanced grants and is
granted), for every requester. Induction invariants: pointer range, and per requester the
wait count plus its distance from the priority pointer is at most N.

.. list-table::
   :header-rows: 1
   :widths: 18 30 14 12 10

   * - Task
     - Engine
     - Depth
     - Time (s)
     - Result
   * - n2_pdr, n3_pdr, n4_pdr, n16_pdr
     - abc pdr
     - unbounded
     - 0.7, 0.8, 0.7, 4.4
     - PASS
   * - n2_kind, n3_kind, n4_kind, n16_kind
     - smtbmc yices, k-induction
     - 8
     - 0.9, 1.3, 1.3, 2.1
     - PASS
   * - n2_cover, n4_cover, n16_cover
     - smtbmc yices, BMC
     - 20
     - 0.8, 1.0, 16.0
     - PASS

ut_cdc_handshake
----------------

Harness ``dv/formal/ut_cdc_handshake/ut_cdc_handshake_fv.sv`` (REQ_W 4, RSP_W 4, HOLD_CYC 3;
the design uses 8), in the multiclock mode: both clocks are free, so every ratio and phase
of the two clocks is covered, and both resets are free and independent: either domain may
be reset alone or with the other, at any time and for any length. Each reset reaches the
cell as from a reset synchronizer (asserted at once, released at an edge of its own clock);
the synchronizer flops are ideal (no metastability model). ``src_start`` while busy and
``dst_ack`` without a pending request are allowed and must be ignored. The reference state
uses two token pairs, each token written by one domain, so that no count wraps: "to
deliver" (made to differ at an accepted start, equal again at ``dst_req`` or ``src_fail``)
and "acknowledged" (equal at an accepted start, made to differ at an accepted
acknowledge). Checker ``rtl/common/ut_cdc_handshake_chk.sv``.

.. list-table::
   :header-rows: 1
   :widths: 40 22 22

   * - Property
     - sby form
     - Concurrent SVA in the checker
   * - ``dst_req`` only for a started transfer neither delivered nor failed: no request out
       of nothing, none twice, none after ``src_fail``, across a reset of either side
     - ``a_req_fresh``
     - ``a_req_fresh``
   * - ``dst_req_data`` is the data of that start
     - ``a_req_data``
     - ``a_req_data``
   * - ... and holds until the acknowledge
     - ``a_req_data_stable_dst``
     - ``a_req_data_stable_dst``
   * - ``src_done`` and ``src_fail`` only for an open transfer
     - ``a_end_open``
     - ``a_end_open``
   * - never both in one cycle
     - ``a_done_fail_excl``
     - ``a_done_fail_excl``
   * - ``src_busy`` high while a transfer is open
     - ``a_busy_open``
     - ``a_busy_open``, ``a_busy_rise``
   * - ``src_done`` only after the acknowledge of its transfer
     - ``a_done_acked``
     - ``a_done_acked``
   * - ... with the data of that acknowledge
     - ``a_rsp_data``
     - ``a_rsp_data``
   * - An acknowledge level that stays high returns within 2 source edges
     - ``a_done_bound``
     - ``a_done_bound`` (bound 4 cycles: it allows one late resolution)
   * - While the destination is in reset, a transfer with its request raised ends within 2
       source edges
     - ``a_fail_bound_req``
     - ``a_fail_bound_req`` (bound 4 cycles)
   * - ... and a held start within HOLD_CYC + 2
     - ``a_fail_bound``
     - ``a_fail_bound`` (bound HOLD_CYC + 4 cycles)

The checker's ``a_no_start_busy`` and ``a_ack_pending`` are rules for the users of the cell;
the harness does not assume them. The request latency without resets (``dst_req`` after the
second destination edge) has no property here; the unit bench checks it edge by edge.
``a_done_bound`` reads the cell's acknowledge flop (an acknowledge cleared by a destination
reset is covered by ``a_fail_bound_req``), and ``a_fail_bound_req`` its request flop.
Covers: ``c_two_transfers`` (a second transfer completes), ``c_ack_with_req`` (``dst_ack``
in the ``dst_req`` cycle), ``c_fail_waiting`` (a transfer with its request raised fails),
``c_done_after_fail`` (a transfer completes after one failed), ``c_req_after_src_reset``
(the destination serves a request whose source was reset after raising it). The
k-induction task of the earlier toggle design is gone: its invariants do not hold for the
level handshake, and none were written for it; the proof is PDR only.

.. list-table::
   :header-rows: 1
   :widths: 18 30 14 12 10

   * - Task
     - Engine
     - Depth
     - Time (s)
     - Result
   * - pdr
     - abc pdr
     - unbounded
     - 12
     - PASS
   * - cover
     - smtbmc yices, BMC
     - 60
     - 29
     - PASS

Deliberate bugs of the crossing, each applied to a copy of ``ut_cdc_handshake.sv`` and
run with the ``pdr`` task, as ``scripts/formal.py`` runs its list (all of them are in that
list): each gives a counterexample of the property named.

.. list-table::
   :header-rows: 1
   :widths: 50 26

   * - Old text -> new text
     - Failing property
   * - ``if (src_start_en) src_req_data_q <= src_req_data;`` ->
       ``if (src_start) src_req_data_q <= src_req_data;``
     - ``a_req_data``
   * - ``assign dst_req    = dst_armed_q && dst_idle && dst_req_lvl;`` ->
       ``assign dst_req    = dst_idle && dst_req_lvl;`` (no rearming after a reset)
     - ``a_req_fresh``, ``a_req_data``
   * - ``assign src_link_rst_n = src_rst_n && src_dst_rst_n;`` ->
       ``assign src_link_rst_n = src_rst_n;`` (link level not cleared by a destination reset)
     - ``a_done_acked`` (run alone); ``a_done_bound`` in the ``scripts/formal.py`` run (PDR
       reports the first property it refutes)
   * - ``assign dst_rdy_rst_n = dst_rst_n && dst_link_rst_n;`` ->
       ``assign dst_rdy_rst_n = dst_rst_n;`` (ready not cleared by a source reset)
     - ``a_done_acked``
   * - ``assign src_fail      = (src_busy_q && src_req_q && !src_dst_up) || src_timeout;`` ->
       ``assign src_fail      = src_timeout;``
     - ``a_fail_bound_req``
   * - ``assign src_timeout   = src_hold && !src_dst_up && (src_hold_q == HOLD_LAST);`` ->
       ``assign src_timeout   = 1'b0;``
     - ``a_fail_bound``
   * - same line -> ``assign src_timeout   = !src_dst_up && (src_hold_q == HOLD_LAST);``
     - ``a_end_open``
   * - ``src_fail`` line -> the same ``|| src_done``
     - ``a_done_fail_excl``
   * - ``assign src_done      = src_busy_q && src_req_q && src_dst_up && src_ack;`` -> the
       same ``&& src_rdy``
     - ``a_done_bound``
   * - ``assign src_busy      = src_busy_q || (src_dst_up && !src_peer_idle);`` ->
       ``assign src_busy      = src_busy_q;`` (no return to zero)
     - ``a_done_acked``
   * - same line -> ``assign src_busy      = src_dst_up && !src_peer_idle;``
     - ``a_busy_open``
   * - ``if (dst_ack_en) dst_rsp_data_q <= dst_rsp_data;`` ->
       ``if (dst_ack) dst_rsp_data_q <= dst_rsp_data;``
     - ``a_rsp_data``

``a_req_data_stable_dst`` has no bug of its own: the two mutations tried that change the
request data under a pending request (a load on every ``src_start``, a load once the ready
level falls) fail ``a_req_data`` first. Two terms were found redundant under the ideal
synchronizers of the proof and are kept for a one-edge skew between two synchronizers:
``src_dst_up`` in ``src_done`` (an acknowledge and a destination reset seen in different
cycles) and ``dst_alive_q`` in the arming condition (with the mutation the proof still
passes).

ut_sched
--------

Harness ``dv/formal/ut_sched/ut_sched_fv.sv``; checker ``rtl/sched/ut_sched_chk.sv``. The
scheduler is closed by an abstract landing buffer and read engine that keep the interface
contract of :doc:`units/sched`: the grant visible in cycle G allocates in G+1 unless the
sequencer drops it (free input); the registered counts include every allocation up to the
previous cycle; slots and read-engine entries are released at any time, several per cycle.
The total of slots in use and the slots of latency-class channels are counters of their own,
released by free counts, apart from the per-channel counts: this covers every release
pattern of the landing buffer and keeps the sums over the channels out of the proof. Work,
pipeline masks, head marks, drops and releases are free inputs; the configuration (``prio``,
``weight``, ``lat_class``, ``rd_credits``) is a free constant.

.. list-table::
   :header-rows: 1
   :widths: 40 22 22

   * - Property
     - sby form
     - Concurrent SVA in the checker
   * - Every grant went to a channel eligible in the decision cycle by the rules of
       :doc:`units/sched` (work, not masked, read credit, read-engine room, landing slot with
       the reservation rules, grants in flight), recomputed from the ports
     - ``a_grant_eligible``
     - ``a_grant_eligible``
   * - ... with work, not busy, and not the previous grant
     - ``a_grant_pending``, ``a_grant_not_busy``, ``a_grant_not_repeated``
     - ``a_grant_not_masked``
   * - One grant per cycle: the winner select is one-hot or zero and names the next grant
     - ``a_win_onehot``
     - ``a_win_onehot``
   * - An eligible latency-class channel takes the grant (it or another latency-class
       channel)
     - ``a_lat_first``
     - ``a_lat_first``
   * - Latency-class slot rule at allocation: a free reserve slot, or a bulk slot with
       HEAD_RESERVE more left
     - ``a_alloc_lat``
     - at the decision only, inside ``a_grant_eligible``
   * - A bulk burst finds a bulk slot and leaves the head reserve unless its channel was the
       head
     - ``a_alloc_bulk``, ``a_alloc_head_reserve``
     - ``a_slots_bulk_nonneg``; head reserve at the decision inside ``a_grant_eligible``
   * - A free slot exists at every allocation; slots in use within the buffer
     - ``a_alloc_slot``, ``a_slot_bound``
     - ``a_slots_all_nonneg``
   * - Credit counters within bounds: a channel allocates only below its read credits and
       never holds more
     - ``a_alloc_credit``, ``a_held_credit``
     - ``g_chan[c].a_credit_nonneg``
   * - Read-engine room at every allocation; entries in use at most RD_BURSTS
     - ``a_alloc_room``, ``a_room_bound``
     - ``a_room_nonneg``

Read-engine reserve of the latency class (one entry kept free of bulk bursts while a channel
is in the latency class, whatever the latency class holds): the harness tracks the entries
each class uses, with one release per class and cycle. Properties ``a_elig_exact`` (the
design's eligible vector equals the one recomputed from the rules, both ways),
``a_alloc_room_reserve`` (a bulk burst leaves the reserve), ``a_bulk_room`` (bulk bursts
never use more than RD_BURSTS - 1 entries while a channel is in the latency class) and
``a_lat_room_bound``, with the invariants ``i_alloc_room``, ``i_next_room``, ``i_res`` and
``i_bulk_room`` for k-induction, and the covers ``c_room_last_lat`` and
``c_room_last_bulk``; the checker holds ``a_elig_exact`` and ``a_room_reserve`` as
concurrent SVA. The harness's abstract landing buffer counts the copy-pool slots lent to
egress apart (``used_lent_q``) and shows ``free_lend``; ``a_lend_bound`` (egress bursts
never hold more than ``LBUF_LEND_SLOTS`` copy-pool slots) and ``a_lend_only`` (a lent slot
only while no channel is MM2MM) are proved, with the invariant ``i_lend_apart`` for
k-induction, and the covers ``c_lend`` and ``c_lend_last`` (an egress burst without the head
mark takes the last slot egress may borrow).

The checker's ``a_fair`` (a bound on the wait of an eligible channel) and
``a_grant_chan_range`` have no formal counterpart here. Covers: ``c_lat_last_reserve`` (a
latency-class burst takes the last reserve slot), ``c_credit_last`` (a channel allocates its
last credit), ``c_lat_over_bulk`` (a latency-class grant while a bulk channel is eligible),
and in link-bringup only ``c_head_last_bulk`` (the head channel takes the last bulk slot) and
``c_room_last`` (the last read-engine entry): in chiplet-io these take about 30 allocations
from reset, beyond the reach of the cover BMC. Induction invariants: the scheduler's copy of
the previous grant equals the harness's, each level's turn holder agrees with its index, and
the counts leave room for the two grants in flight, each with its slot class.

.. list-table::
   :header-rows: 1
   :widths: 18 30 14 12 10

   * - Task
     - Engine
     - Depth
     - Time (s)
     - Result
   * - lb_pdr
     - abc pdr
     - unbounded
     - 13.8
     - PASS
   * - lb_kind, cio_kind
     - smtbmc yices, k-induction
     - 3
     - 2.1, 9.9
     - PASS
   * - lb_cover
     - smtbmc yices, BMC
     - 24
     - 14.5
     - PASS
   * - cio_cover
     - smtbmc yices, BMC
     - 8
     - 9.5
     - PASS

PDR was tried on chiplet-io and had not finished after about 100 s; it is not a task. With the
slot totals as sums of the 16 per-channel counts, the chiplet-io induction did not finish in
10 minutes either; the separate total counters above closed it.

Checker assertions added from the proofs
----------------------------------------

Three properties proved here were added to the bound checkers as concurrent SVA after the
proofs: ``ut_reg_slice_chk.a_in_ready_after_out_ready`` (``out_ready |=> in_ready``),
``ut_cdc_handshake_chk.a_one_in_flight`` (at the source clock, ``(n_start_q - n_done_q) <=
1``) and ``ut_sched_chk.a_lat_first`` (an eligible latency-class channel makes the next
grant a latency-class grant). They run in the unit benches and the top-level tests of
``make test``.

ut_sched_wr
-----------

Harness ``dv/formal/ut_sched_wr/ut_sched_wr_fv.sv``: the AW arbiter of the write engine
with the write engine free: ``wr_sched_ready`` is a free input and ``wr_sched_req`` is
ready less a free mask (a request implies ready, the engine's contract; a ready channel may
be masked for any number of cycles); the configuration and a tracked channel are free
constants; reset may come again at any time. Checker ``rtl/sched/ut_sched_wr_chk.sv``
holds the same properties as concurrent SVA.

============================  ================================================  ==========
Property                      Meaning                                           Tasks
============================  ================================================  ==========
``a_grant_requested``         every grant names a channel that requested in     lb_pdr,
                              the cycle before                                  cio_kind
``a_win_onehot``              one winner per cycle, and it is the next grant    lb_pdr,
                                                                                cio_kind
``a_lat_first``               a latency-class request makes the next grant a    lb_pdr,
                              latency-class grant                               cio_kind
``a_fair_grants``             while the tracked channel requests without a      lb_pdr
                              break, other latency-class channels take at most
                              NUM_CH - 1 grants before it, other channels of
                              its level at most (NUM_CH - 1) x 15
``c_wait_turn``,              the fairness bounds are reached                   lb_cover,
``c_lat_wait``                                                                  cio_cover
============================  ================================================  ==========

PDR with the fairness property on chiplet-io did not finish in 15 minutes, so chiplet-io
proves the first three properties by k-induction (with the turn invariants) and
link-bringup all four by PDR.

ut_lbuf_pool
------------

Harness ``dv/formal/ut_lbuf_pool/ut_lbuf_pool_fv.sv``; checkers
``rtl/lbuf/ut_lbuf_pool_chk.sv`` (bound to ``ut_lbuf_pool``) and ``rtl/lbuf/ut_lbuf_chk.sv``
(bound to ``ut_lbuf``). The product's slot accounting ``ut_lbuf_pool`` (the pool charge of
every allocation, the slots held per charge, the lending bound and the scheduler status
with its order-room caps) runs with the product's scheduler ``ut_sched``, so every
allocation comes from a grant made by the scheduler's rules on the status the accounting
shows. The rest is abstract: the slot array, the slot lists and the bank array are not in
the proof. A grant allocates in the cycle after it is visible unless the sequencer drops it;
the head marks are free inputs under the landing buffer's contract (at most one channel per
order, the bulk mark only on a bulk egress channel, the copy mark only on a copy channel,
no channel in two vectors: assumption ``m_marks``, asserted in the product by
``ut_lbuf_pkt_chk``, ``ut_lbuf_chk`` and ``ut_sched_chk``), and the accounting sees at an
allocation the marks of its grant's decision cycle (the contract that a mark does not
change between the decision and the allocation, argued in :doc:`units/lbuf`). Up to three
slots are freed per cycle, each of a charge and kind (allocated with or without the head
mark of its pool's order) that holds one, at any time (``m_free_held``): the consumers free
in any order, so the proof covers every release pattern, and the safety form of deadlock
freedom is proved rather than liveness. Packet orders: one FIFO level per order; an
allocation of a packet's first burst (free input) granted without its order's head mark
pushes one entry, a marked one none (its packet is open, or it becomes the head of an
empty order: the case of two grants made while the latency order looked empty, which
pushes one entry more into the FIFO's ``HEAD_RESERVE`` extra entries, is not modelled);
entries leave at any time, as dead entries do. The configuration (direction, class,
credits, priorities) is a free constant.

.. list-table::
   :header-rows: 1
   :widths: 40 22 22

   * - Property
     - sby form
     - Concurrent SVA in the checker
   * - Each pool's charged count never exceeds its size (the copy pool with its lent slots)
     - ``a_pool_size``
     - ``ut_lbuf_pool_chk.a_pool_size``
   * - Lent slots never exceed ``LBUF_LEND_SLOTS``; egress borrows only while no channel is
       MM2MM
     - ``a_lend_bound``, ``a_lend_only``
     - ``a_lend_bound``; ``a_lend_keeps`` (a lent slot leaves the copy pool more than
       ``HEAD_RESERVE`` free)
   * - Free counts match allocations minus frees: the held count of every charge equals the
       allocations less the frees of that charge, counted in the harness
     - ``a_held_count``
     - ``a_held_count``, ``a_free_held``; ``ut_lbuf_slots_chk.a_pools_conserved`` (held
       slots equal the slots of the consume lists, and with the free list ``LBUF_SLOTS``)
   * - The status is each pool's free count capped by the order rooms
     - ``a_status``
     - ``a_status`` (range only)
   * - Every allocation, a head-marked one in particular, finds a free slot in the pool it
       is charged to, a pool of its consumer or the reserve
     - ``a_alloc_slot``, ``a_head_slot``, ``a_alloc_consumer``
     - ``a_alloc_slot``, ``a_alloc_consumer``
   * - A burst without the head mark of its pool's order never takes the pool's last
       ``HEAD_RESERVE`` slots: the slots held without the mark leave ``HEAD_RESERVE`` free in
       the reserve, the egress pool and the copy pool (lent slots included), so the head of
       each order finds ``HEAD_RESERVE`` slots of its pool once the slots of marked bursts
       are freed
     - ``a_unmarked_lat``, ``a_unmarked_eg``, ``a_unmarked_cp``
     - at the allocation: ``a_lat_head_reserve``, ``a_eg_head_reserve``,
       ``ut_lbuf_chk.a_cp_head_reserve``
   * - No packet order overflows, dead entries included: at most ``LBUF_SLOTS`` entries
       behind each head
     - ``a_order_room``
     - ``ut_lbuf_chk.g_order[o].a_order_no_overflow`` (every push finds room in the order's
       FIFO of ``LBUF_SLOTS + HEAD_RESERVE`` entries)

Covers: ``c_lend_last`` (an egress burst borrows the last slot egress may take),
``c_head_last_eg`` (the egress head takes the egress pool's last slot), ``c_order_full`` (an
order holds ``LBUF_SLOTS`` entries while the egress pool has free slots: dead entries),
``c_copy_head_last`` (the copy head takes the copy pool's last slot),
``c_copy_lat_head_last`` (a latency-class copy burst takes it as the holder of the copy
mark), ``c_cp_lat_order_full`` (the latency copy order holds ``LBUF_SLOTS`` entries while
the copy pool has free slots). The harness has the four packet orders of the landing buffer
(bulk and latency egress, bulk and latency copy); the copy mark is one vector for both copy
orders, and ``room_cp`` is the room of the fuller copy order.

.. list-table::
   :header-rows: 1
   :widths: 18 30 14 12 10

   * - Task
     - Engine
     - Depth
     - Time (s)
     - Result
   * - lb_pdr
     - abc pdr
     - unbounded
     - 325.6
     - PASS
   * - lb_cover
     - smtbmc yices, BMC
     - 40
     - 158.8
     - PASS

Only link-bringup is proved. For chiplet-io (16 channels) PDR had not finished after 25
minutes (time-out, undecided) and BMC had reached 16 steps after 10 minutes (too short to
reach the lending states, about 22 allocations from reset); neither is a task. The
accounting is the same logic in both configurations (counts and comparisons of
``SLOT_W + 1`` bits; the scheduler's per-channel terms are the same per channel), but the
chiplet-io proof is not done. The properties run as concurrent SVA in both configurations in
every top-level test.

Deliberate test bugs
--------------------

Each bug below is a deliberate test bug: ``scripts/formal.py`` applies it to a copy of the
RTL file in ``build/formal/bugs/`` and runs every prove task of the block on the copy. Every
PDR task must find a counterexample. A k-induction task must find one within its depth or
fail to close the induction (status UNKNOWN). The last column is from the run below.

.. list-table::
   :header-rows: 1
   :widths: 6 12 36 26

   * - Bug
     - Block
     - Old text -> new text
     - Failing property
   * - 1
     - ut_fifo
     - ``assign entry_en = wr_en && (wr_ptr_q == PTR_W'(e));`` ->
       ``assign entry_en = wr_valid && (wr_ptr_q == PTR_W'(e));``
     - d1_pdr (counterexample): ``a_track_head``; d2_pdr (counterexample):
       ``a_track_head``; d3_pdr (counterexample): ``a_track_head``; d4_pdr
       (counterexample): ``a_track_head``; d8_pdr (counterexample): ``a_track_head``;
       d1_kind (counterexample): ``a_track_head``, ``i_track_entry``; d2_kind
       (counterexample): ``a_track_head``, ``i_track_entry``; d3_kind (counterexample):
       ``a_track_head``, ``i_track_entry``; d4_kind (counterexample): ``a_track_head``,
       ``i_track_entry``; d8_kind (no longer closes): ``a_track_head``, ``i_track_entry``;
       d16_kind (no longer closes): ``a_track_head``, ``i_track_entry``; d32_kind (no
       longer closes): ``a_track_head``, ``i_track_entry``
   * - 2
     - ut_reg_slice
     - ``if (out_data_en) out_data_q <= skid_valid_q ? skid_data_q : in_data;`` ->
       ``if (out_data_en) out_data_q <= in_data;``
     - pdr (counterexample): ``a_track_head``; kind (counterexample): ``a_track_head``
   * - 3
     - ut_rr_arb
     - ``assign pick_req  = (req_upper != '0) ? req_upper : req;`` ->
       ``assign pick_req  = req;``
     - n2_pdr (counterexample): ``a_fair``; n3_pdr (counterexample): ``a_fair``; n4_pdr
       (counterexample): ``a_fair``; n16_pdr (counterexample): ``a_fair``; n2_kind
       (counterexample): ``a_fair``; n3_kind (counterexample): ``a_fair``; n4_kind
       (counterexample): ``i_wait_dist``; n16_kind (counterexample): ``i_wait_dist``
   * - 4
     - ut_cdc_handshake
     - ``if (src_start_en) src_req_data_q <= src_req_data;`` ->
       ``if (src_start) src_req_data_q <= src_req_data;``
     - pdr (counterexample): ``a_req_data``
   * - 5
     - ut_cdc_handshake
     - ``assign dst_req    = dst_armed_q && dst_idle && dst_req_lvl;`` ->
       ``assign dst_req    = dst_idle && dst_req_lvl;``
     - pdr (counterexample): ``a_req_data``, ``a_req_fresh``
   * - 6
     - ut_cdc_handshake
     - ``assign src_link_rst_n = src_rst_n && src_dst_rst_n;`` ->
       ``assign src_link_rst_n = src_rst_n;``
     - pdr (counterexample): ``a_req_fresh``
   * - 7
     - ut_cdc_handshake
     - ``assign dst_rdy_rst_n = dst_rst_n && dst_link_rst_n;`` ->
       ``assign dst_rdy_rst_n = dst_rst_n;``
     - pdr (counterexample): ``a_req_fresh``
   * - 8
     - ut_cdc_handshake
     - ``assign src_fail      = (src_busy_q && src_req_q && !src_dst_up) || src_timeout;`` ->
       ``assign src_fail      = src_timeout;``
     - pdr (counterexample): ``a_fail_bound_req``
   * - 9
     - ut_cdc_handshake
     - ``assign src_timeout   = src_hold && !src_dst_up && (src_hold_q == HOLD_LAST);`` ->
       ``assign src_timeout   = 1'b0;``
     - pdr (counterexample): ``a_fail_bound``
   * - 10
     - ut_cdc_handshake
     - ``assign src_done      = src_busy_q && src_req_q && src_dst_up && src_ack;`` ->
       ``assign src_done      = src_busy_q && src_req_q && src_dst_up && src_ack && src_rdy;``
     - pdr (counterexample): ``a_done_bound``
   * - 11
     - ut_cdc_handshake
     - ``assign src_busy      = src_busy_q || (src_dst_up && !src_peer_idle);`` ->
       ``assign src_busy      = src_busy_q;``
     - pdr (counterexample): ``a_done_acked``
   * - 12
     - ut_cdc_handshake
     - ``if (dst_ack_en) dst_rsp_data_q <= dst_rsp_data;`` ->
       ``if (dst_ack) dst_rsp_data_q <= dst_rsp_data;``
     - pdr (counterexample): ``a_rsp_data``
   * - 13
     - ut_sched
     - ``< CMP_W'(regs_all_cfg[c].rd_credits));`` ->
       ``<= CMP_W'(regs_all_cfg[c].rd_credits));``
     - lb_pdr (counterexample): ``a_elig_exact``; lb_kind (counterexample): ``a_elig_exact``;
       cio_kind (counterexample): ``a_elig_exact``
   * - 14
     - ut_sched
     - ``slot_ok[c] = lat_ok[c] || pool_ok[c];`` ->
       ``slot_ok[c] = lat_ok[c] || eg_head_ok;``
     - lb_pdr (counterexample): ``a_elig_exact``; lb_kind (no longer closes):
       ``a_elig_exact``; cio_kind (no longer closes): ``a_elig_exact``
   * - 15
     - ut_sched
     - ``lat_res_ok   = (CMP_W'(lbuf_sched_slots.free_lat) > CMP_W'(n_flight) + CMP_W'(HEAD_RESERVE));`` ->
       ``lat_res_ok   = lat_slot_ok;``
     - lb_pdr (counterexample): ``a_elig_exact``; lb_kind (no longer closes):
       ``a_elig_exact``; cio_kind (no longer closes): ``a_elig_exact``
   * - 16
     - ut_sched
     - ``lend_ok      = (CMP_W'(lbuf_sched_slots.free_lend) > CMP_W'(n_flight));`` ->
       ``lend_ok      = (lbuf_sched_slots.free_lend != '0);``
     - lb_pdr (counterexample): ``a_grant_eligible``; lb_kind (no longer closes):
       ``a_elig_exact``; cio_kind (no longer closes): ``a_elig_exact``
   * - 17
     - ut_sched
     - ``if (lend) pool_ok[c] = pool_ok[c] || lend_ok;`` ->
       ``if (lend) pool_ok[c] = pool_ok[c] || cp_head_ok;``
     - lb_pdr (counterexample): ``a_grant_eligible``; lb_kind (no longer closes):
       ``a_elig_exact``; cio_kind (no longer closes): ``a_elig_exact``
   * - 18
     - ut_sched
     - ``lat_ok[c] = lat_res_ok || (!copy[c] && lbuf_sched_lat_head[c] && lat_slot_ok);`` ->
       ``lat_ok[c] = lat_res_ok || (lbuf_sched_lat_head[c] && lat_slot_ok);``
     - lb_pdr (counterexample): ``a_elig_exact``; lb_kind (no longer closes):
       ``a_elig_exact``; cio_kind (no longer closes): ``a_elig_exact``
   * - 19
     - ut_sched
     - ``lend    = lend && !copy[c];`` ->
       ``lend    = 1'b1;``
     - lb_pdr (counterexample): ``a_elig_exact``; lb_kind (no longer closes):
       ``a_elig_exact``; cio_kind (no longer closes): ``a_elig_exact``
   * - 20
     - ut_sched
     - ``pool_ok[c] = eg_slot_ok || (lbuf_sched_head[c] && eg_head_ok);`` ->
       ``pool_ok[c] = eg_head_ok;``
     - lb_pdr (counterexample): ``a_grant_eligible``; lb_kind (no longer closes):
       ``a_elig_exact``; cio_kind (no longer closes): ``a_elig_exact``
   * - 21
     - ut_sched
     - ``pool_ok[c] = cp_slot_ok || (lbuf_sched_cp_head[c] && cp_head_ok);`` ->
       ``pool_ok[c] = cp_slot_ok || (lbuf_sched_head[c] && cp_head_ok);``
     - lb_pdr (counterexample): ``a_elig_exact``; lb_kind (no longer closes):
       ``a_elig_exact``; cio_kind (no longer closes): ``a_elig_exact``
   * - 22
     - ut_sched
     - ``copy[c] = (regs_all_cfg[c].dir == DIR_MM2MM);`` ->
       ``copy[c] = 1'b0;``
     - lb_pdr (counterexample): ``a_alloc_head_reserve``; lb_kind (no longer closes):
       ``a_elig_exact``; cio_kind (no longer closes): ``a_elig_exact``
   * - 23
     - ut_sched
     - ``room_bulk_ok = (CMP_W'(rd_sched_room) > CMP_W'(n_flight) + rd_reserve);`` ->
       ``room_bulk_ok = (CMP_W'(rd_sched_room) > CMP_W'(n_flight));``
     - lb_pdr (counterexample): ``a_elig_exact``; lb_kind (no longer closes):
       ``a_elig_exact``; cio_kind (no longer closes): ``a_elig_exact``
   * - 24
     - ut_sched
     - ``room_ok[c] = room_lat_ok;`` ->
       ``room_ok[c] = room_bulk_ok;``
     - lb_pdr (counterexample): ``a_elig_exact``; lb_kind (no longer closes):
       ``a_elig_exact``; cio_kind (no longer closes): ``a_elig_exact``
   * - 25
     - ut_sched
     - ``rd_reserve = lat_any ? CMP_W'(RD_LAT_RESERVE) : '0;`` ->
       ``rd_reserve = '0;``
     - lb_pdr (counterexample): ``a_elig_exact``; lb_kind (no longer closes):
       ``a_elig_exact``; cio_kind (no longer closes): ``a_elig_exact``
   * - 26
     - ut_lbuf_pool
     - ``f_lend             = PCNT_W'(LBUF_LEND_SLOTS) - held_d[POOL_LENT];`` ->
       ``f_lend             = PCNT_W'(LBUF_LEND_SLOTS);``
     - lb_pdr (counterexample): ``a_status``, ``a_unmarked_eg``
   * - 27
     - ut_lbuf_pool
     - ``status_d.free_lend = (lend_s < room_eg) ? lend_s : room_eg;`` ->
       ``status_d.free_lend = lend_s;``
     - lb_pdr (counterexample): ``a_order_room``, ``a_status``
   * - 28
     - ut_lbuf_pool
     - ``a_eg_take  = (int'(free_eg_q) > HEAD_RESERVE) ||`` ->
       ``a_eg_take  = (free_eg_q != '0) ||``
     - lb_pdr (counterexample): ``a_unmarked_eg``
   * - 29
     - ut_lbuf_pool
     - ``((int'(free_lat_q) > HEAD_RESERVE) || (!alloc_copy && mark_lat[alloc_chan]) ||`` ->
       ``((free_lat_q != '0) || (!alloc_copy && mark_lat[alloc_chan]) ||``
     - lb_pdr (counterexample): ``a_unmarked_lat``
   * - 30
     - ut_lbuf_pool
     - ``2'(free_valid[2] && (free_pool[2] == pool_e'(p)));`` ->
       ``2'(1'b0);``
     - lb_pdr (counterexample): ``a_held_count``, ``a_status``
   * - 31
     - ut_lbuf_pool
     - ``status_d.free_lat  = (f_lat < room_lat_s) ? f_lat : room_lat_s;`` ->
       ``status_d.free_lat  = f_lat;``
     - lb_pdr (counterexample): ``a_status``
   * - 32
     - ut_sched_wr
     - ``grant_q <= grant_d;`` ->
       ``grant_q <= grant_d.valid ? grant_d : grant_q;``
     - lb_pdr (counterexample): ``a_grant_requested``; cio_kind (no longer closes):
       ``a_grant_requested``
   * - 33
     - ut_sched_wr
     - ``if (lat_valid) begin`` ->
       ``if (lat_valid && !lvl_valid[NUM_PRIO-1]) begin``
     - lb_pdr (counterexample): ``a_lat_first``; cio_kind (no longer closes): ``a_lat_first``

What was run
------------

The latency copy order (this version: four packet orders in the harness, ``room_cp`` the
fuller copy order's room, two covers added): ``python3 scripts/formal.py --build <folder>
ut_lbuf_pool`` ran lb_pdr (PASS, 634 s), lb_cover (PASS, 429 s, every cover reached) and
the deliberate bugs 26 to 31 in lb_pdr, each giving a counterexample: ``formal: 8 passed,
0 failed``, 2,041 s wall time on a loaded machine. ``ut_sched`` and the other blocks were
not run on this version (their harnesses and RTL are unchanged by it).

Bounded lending, the kept read-engine reserve and the new ``ut_lbuf_pool`` harness (this
version): ``python3 scripts/formal.py ut_sched ut_sched_wr`` gives ``formal: 52 passed, 0
failed`` (the nine tasks; bugs 13 to 25 each in lb_pdr, lb_kind and cio_kind, bugs 32 and 33
in lb_pdr and cio_kind), 614 s wall time on a loaded machine; ``python3 scripts/formal.py
ut_lbuf_pool`` gave ``formal: 8 passed, 1 failed``: lb_pdr (326 s), lb_cover (159 s) and the
six deliberate bugs 26 to 31 in lb_pdr (28 s to 961 s each; the last column of the table
for rows 13 to 33 is from these two runs) passed, and a chiplet-io BMC task of depth 30,
since removed, was stopped after 16 steps in 827 s (the failure). The chiplet-io PDR of the
same harness, run alone, timed out after 25 minutes undecided; neither chiplet-io task is in
the ``.sby`` file. After that task was removed and a local parameter of the harness
renamed, ``python3 scripts/formal.py --no-bugs ut_lbuf_pool`` gave ``formal: 2 passed, 0
failed`` (lb_pdr 564 s, lb_cover 70 s); the bugs were not run again on that final harness.
The whole ``make formal`` was not run on this version; the rows 1 to 12
and the run below are from earlier versions.

``python3 scripts/formal.py -j 3`` ran 42 tasks (ut_fifo 17, ut_rr_arb 11, ut_sched 5,
ut_sched_wr 4, ut_reg_slice 3, ut_cdc_handshake 2) and 51 deliberate-bug tasks, three at a
time: ``formal: 93 passed, 0 failed``, 69 s wall time for the whole script; the last column of
the table above is from this run. That run, the ut_sched property table and task times above
and the ut_sched and ut_sched_wr rows of the deliberate-bug table predate the landing-slot
pools, the latency-reserve head rule and the copy path. On the committed design with the copy
path integrated, the two scheduler harnesses were run again alone:
``python3 scripts/formal.py ut_sched`` gives ``formal: 44 passed, 0 failed`` (the five tasks
and the 13 deliberate bugs of the script's list for ``ut_sched``, each in lb_pdr, lb_kind and
cio_kind) and ``python3 scripts/formal.py ut_sched_wr`` gives ``formal: 8 passed, 0 failed``
(the four tasks and its two deliberate bugs in both prove tasks); the properties, covers and
bugs of that harness are listed in :doc:`units/sched` (What was run). The whole
``make formal`` was then run on the committed design: 42 tasks and 74 deliberate-bug runs,
``formal: 116 passed, 0 failed``, 168 s wall time. The per-task times in the sections above are
from earlier runs of the same tasks. The Verilator unit benches of ``ut_fifo``,
``ut_reg_slice``, ``ut_rr_arb`` and ``ut_cdc_handshake`` (see :doc:`units/common_tests`),
which carry the bound checkers named above, and the top-level tests, which carry
``ut_sched_chk`` and ``ut_sched_wr_chk``, run in ``make test``.