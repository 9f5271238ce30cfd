Formal proofs of the control blocks
===================================

Function
--------

SymbiYosys proves the contracts of the small control blocks: the FIFO, the register slice
and the round-robin arbiter of the common cells (see :doc:`units/common`), the
pulse-and-acknowledge crossing, the channel scheduler and the AW arbiter (see
:doc:`units/sched`), the landing buffer's slot accounting together with the channel
scheduler (``ut_lbuf_pool``, see :doc:`units/lbuf`; link-bringup only), the rate
regulators' level bounds (``ut_sched_rate``, see :doc:`units/sched`), the ingress port's
routing and drop decision (see :doc:`units/stream`), the write engine's issue counters
(see :doc:`units/wr`) and the SEC-DED codec of one codeword (see :doc:`units/common`).
These proofs are unbounded: PDR (``abc pdr``) or k-induction (``smtbmc yices``). The write
engine's B tracking and its write-buffer credit counters, the rate regulators' window bound
and the inline CRC32C engine are checked by bounded model checking only (``bmc`` tasks, a
stated number of cycles from reset): that is not a proof, and their sections say what is
missing. Cover tasks show
that the boundary states the properties are about are reached from reset. Each property is
also written as concurrent SVA in the checker bound to the block, which runs in the Verilator
tests with assertions on; the tables below name that assertion, or say that the checker has
none.

Layout and conventions
----------------------

* ``dv/formal/<block>/<block>.sby``: the tasks of one block. ``pdr`` tasks prove the
  properties with PDR; ``kind`` tasks prove them by k-induction, with ``UT_FV_INDUCTION``
  defined, which adds the invariants (labels ``i_*``) that make the induction close; those
  invariants are proved as well. ``bmc`` tasks check the properties on every trace of the
  stated depth from reset (bounded, not a proof). ``cover`` tasks reach every ``c_*`` cover
  from reset by BMC.
  A task prefix names the parameter set: ``d<DEPTH>`` for the FIFO, ``n<N>`` for the
  arbiter, ``w<DW>`` for the SEC-DED codec, ``lb`` (link-bringup) and ``cio`` (chiplet-io)
  for the blocks built from the configuration packages.
* ``dv/formal/<block>/<block>_fv.sv``: the proof harness. The block's inputs are free
  inputs of the harness; the first cycle is a reset cycle, and reset may come again at any
  time. Reference state (counts of handshakes, a tracked entry, wait counters) is built from
  the ports only. Each property is one clocked expression (``assert property`` of a Boolean
  expression), the form that the formal front end accepts; labels start with ``a_``
  (property), ``i_`` (induction invariant), ``c_`` (cover) and ``m_`` (assumption).
* ``scripts/formal.py`` runs every task of every ``.sby`` file into ``build/formal/``, as
  many at a time as the machine has processors (``-j`` sets another number), then the
  deliberate test bugs below, and prints one line per task and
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

The design instantiates the FIFO (alone or inside ``ut_fifo_ecc``) with these depths, read
from the RTL's parameters: chiplet-io 2, 3, 8, 16 and 33 (the landing buffer's packet
orders, LBUF_SLOTS + 1); link-bringup 1, 2, 3, 4, 8 and 17. k-induction proves DEPTH 1 to
4, 8, 16 and 32, PDR DEPTH 1 to 4 and 8; depths 17 and 33 and the other depths were not
run.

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
(the destination serves a request whose source was reset after raising it). The proof is
PDR only: no k-induction invariants are written for the level handshake.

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

Read-engine reserve of the latency class (one entry not held by latency-class bursts, while
a channel is in the latency class): the harness tracks the entries each class uses, with one
release per class and cycle, and leaves ``rd_sched_held`` free except that a latency-class
bit can be set only while latency-class bursts use entries. Properties ``a_elig_exact``
(the design's eligible vector equals the one recomputed from the rules, both ways),
``a_alloc_room_reserve`` (a bulk burst leaves the reserve of its decision cycle),
``a_bulk_room`` (bulk bursts never use more than RD_BURSTS - 1 entries while a channel is in
the latency class) and ``a_lat_room_bound``, with the invariants ``i_alloc_room``,
``i_next_room``, ``i_res`` and ``i_bulk_room`` for k-induction, and the covers
``c_room_last_lat``, ``c_room_last_bulk`` and ``c_room_last_bulk_held``; the checker holds
``a_elig_exact`` and ``a_room_reserve`` as concurrent SVA.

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

Checker assertions from the proofs
----------------------------------

Besides the tables above, two properties proved here are concurrent SVA of the bound
checkers in the same form: ``ut_reg_slice_chk.a_in_ready_after_out_ready`` (``out_ready |=>
in_ready``) and ``ut_sched_chk.a_lat_first`` (an eligible latency-class channel makes the
next grant a latency-class grant). They run in the unit benches and the top-level tests of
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

ut_sched_rate
-------------

Harness ``dv/formal/ut_sched_rate/ut_sched_rate_fv.sv``: the rate regulators alone
(:doc:`units/sched`, section "Rate regulators"), closed by an environment that keeps the
interface contract and nothing more. The register bank's copies of EN and the depth
threshold load in any cycle in which a free "stopped" input is high; the bucket is held full
in the next cycle and while EN is 0; RATE is free in every cycle (live). The read scheduler
grants a channel that is not S2MM only in a cycle in which its output is high, never in two
consecutive cycles; the sequencer issues the read command one cycle after the grant with any
bytes up to BURST_BYTES and any packet end, or drops it. The AW arbiter pops a data slot of
a channel only while its output is high, null and drop slots of any channel, never one
channel in consecutive cycles. A STOPPED channel has no burst between its command (or data
pop) and its pay; the direction and a tracked channel are free constants; reset may come
again at any time. The fill inputs are tied off: a fill's pay and admission are checked by
``ut_sched_rate_chk`` in simulation only. E is the bucket's empty room, D the depth (the
threshold plus BURST_BYTES), in units of 2**-RATE_FRAC bytes. Checker
``rtl/sched/ut_sched_rate_chk.sv`` holds the bucket properties as concurrent SVA and states
the window bound as the level bound it follows from.

============================  ================================================  ===========
Property                      Meaning                                           Tasks
============================  ================================================  ===========
``a_no_underflow``            while the bucket is not held full, E stays below  lb_kind,
                              (D + RATE_DEBT) x 2**RATE_FRAC: the level above   cio_kind,
                              -RATE_DEBT                                        lb_win_bmc
``a_pay_held``                the pay of a packet's first burst (every S2MM     lb_kind,
                              burst) never exceeds the level                    cio_kind,
                                                                                lb_win_bmc
``a_pay_floor``               every pay leaves the level above -RATE_DEBT       lb_kind,
                                                                                cio_kind,
                                                                                lb_win_bmc
``a_no_overflow``             the refill sum fits its width before the          lb_kind,
                              saturation                                        cio_kind,
                                                                                lb_win_bmc
``a_pay_fits``                the integer pay add has no carry                  lb_kind,
                                                                                cio_kind,
                                                                                lb_win_bmc
``a_one_pay``                 no read and write pay of one channel in one       lb_kind,
                              cycle                                             cio_kind,
                                                                                lb_win_bmc
``a_window_acct``             tracked channel, any window (restarted at a free  lb_win_bmc
                              input, at most 1,024 cycles, broken by a hold
                              full): bytes paid x 2**RATE_FRAC + E at the
                              window's start <= E of the cycle + the refills
                              of the window (NUM_CH x the RATE of the cycle
                              before each refill of the channel)
``a_window_bound``            bytes paid in the window <= D + RATE_DEBT + the   lb_win_bmc
                              refills
``a_window_sizes``            the window sums fit their widths                  lb_win_bmc
``c_held``, ``c_full``,       a held cycle; a refill that saturates at the      lb_cover,
``c_pay_all``, ``c_debt``,    depth; a pay of the whole level; a later burst    cio_cover
``c_regrant``                 of an admitted packet paying into a debt; two
                              grants of a regulated channel 0 five cycles
                              apart
============================  ================================================  ===========

Induction invariants (``lb_kind``, ``cio_kind``): the threshold in range; the harness's
record of the admitted packets equals the design's, only read channels have one, and the
registered THR + RATE_DEBT is right while the bucket is not held full; a first burst in
flight implies E <= THR x 2**RATE_FRAC and a later burst of an admitted packet E < (THR +
RATE_DEBT) x 2**RATE_FRAC; a high output implies one of the two; bytes in flight at most
BURST_BYTES; the directions of the grants, commands and pays.

.. list-table::
   :header-rows: 1
   :widths: 18 30 14 12 10

   * - Task
     - Engine
     - Depth
     - Time (s)
     - Result
   * - lb_kind, cio_kind
     - smtbmc yices, k-induction
     - 6
     - not recorded
     - PASS
   * - lb_win_bmc
     - smtbmc yices, BMC (bounded, not a proof)
     - 10
     - not recorded
     - PASS
   * - lb_cover, cio_cover
     - smtbmc yices, BMC
     - 24
     - not recorded
     - PASS

The results are those of ``make formal`` on revision 0fd8341 (What was run), which gives no
figure per task. What is not proved: the window properties, which only the bounded task
checks (10 cycles from reset, link-bringup); the window bound rests on the proved level
bounds and the update rule. The attempts recorded in :doc:`units/sched` (a k-induction of
the window properties that did not finish within 10 minutes at depths 2 to 8, PDR on
link-bringup unfinished after 13 minutes) are not tasks.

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

Write engine and ingress port
-----------------------------

Four harnesses cover the write engine's B tracking, its credit and burst counters and the
ingress port. Each block is checked alone; the blocks around it are free inputs under the
contracts they keep (each contract is an ``m_*`` assumption, listed in the harness header),
and where one harness assumes what another proves, the tables say so. Two of the four are
bounded model checks only (BMC to a stated depth from reset): they show that no trace of
that length breaks a property, not that none ever does, and they do not meet the sign-off
target of an unbounded proof (see the end of this section).

ut_ingress
~~~~~~~~~~

Harness ``dv/formal/ut_ingress/ut_ingress_fv.sv``: the link (TDATA, TKEEP, TLAST, TDEST,
TVALID), the write engine (``wr_ingr_ready``, ``wr_ingr_desc``), the channel directions,
drop mode and drain are free inputs in every cycle. Contracts: the link holds TVALID and
its payload until TREADY and keeps TDEST inside a packet. Reference state from the ports:
the accepted beats not yet left (TDEST, the route decision at the packet's first beat,
first-of-packet, TLAST), the mode of the packet open behind the beat register (written,
dropped, drained or misrouted, by the way its first beat left; a drain of its channel makes
a written or dropped packet a drained one) and the packet open on the write side. The
leave and drop strobes are read inside the port; each use is checked against the rules.
Checker ``rtl/stream/ut_ingress_chk.sv``.

.. list-table::
   :header-rows: 1
   :widths: 40 22 22

   * - Property
     - sby form
     - Concurrent SVA in the checker
   * - The port holds the accepted beats that have not left, at most two
     - ``a_held_count``, ``a_leave_held``
     - ``a_held_count``, ``a_leave_held``
   * - Routing: an offered beat is the oldest, of a packet whose TDEST named an S2MM
       channel below NUM_CH at its first beat, to that channel, with its TLAST
     - ``a_route_chan``
     - ``a_offer_order``, ``a_offer_desc``
   * - An offer only with a descriptor and no drain, never inside a dropped, drained or
       misrouted packet
     - ``a_offer_rule``
     - ``a_offer_rule``, ``a_offer_desc``
   * - Packets never interleave on the write side
     - ``a_no_interleave``
     - ``a_no_interleave``
   * - A misrouted packet is discarded whole, at once, with one GERR.IN_ROUTE pulse after
       its first beat
     - ``a_route_discard``, ``a_route_pulse``
     - ``a_route_discard``, ``a_route_pulse``
   * - Discards only for a misrouted packet or a drain
     - ``a_discard_rule``
     - ``a_discard_rule``
   * - Drop mode drops whole packets: a first beat that finds no descriptor in drop mode,
       then every later beat of that packet; one pulse per dropped beat
     - ``a_drop_rule``, ``a_drop_whole``, ``a_drop_pulse``
     - ``a_drop_rule``, ``a_drop_whole``, ``a_drop_onehot``, ``a_drop_not_bad``
   * - A beat stays only while offered and not taken (WREADY low, the ingress share full)
       or while its channel has no descriptor for it (not misrouted, not draining, not a
       first beat in drop mode); TREADY is low only after such a cycle
     - ``a_stay_reason``, ``a_tready_reason``
     - ``a_stay_reason``, ``a_tready_reason``

Covers: ``c_tready_low``, ``c_drop_second`` (a later beat dropped while a beat is
accepted), ``c_route_pulse``, ``c_drain_open`` (a beat of a drained open packet discarded)
and ``c_interleave_next`` (a new packet of another channel taken behind a full register
stage). Data (TDATA) is carried and never decoded: it is not in these properties (the
checker's ``a_offer_order`` compares it in simulation).

ut_wr_issue
~~~~~~~~~~~

Harness ``dv/formal/ut_wr_issue/ut_wr_issue_fv.sv``: the AW and W issue with its AW
arbiter and its two AW queues (bulk, AWF_DEPTH entries; latency class, AWL_DEPTH entries;
see the AW queue section of :doc:`units/wr`). The write buffer, the B tracking, the drains, AWREADY and WREADY are free inputs;
the configuration (latency class, level, weight) is a free constant. Contracts: a channel's
head slot (ready, null, drop) stays until it is popped and the popped metadata agrees with
it and fits one burst; the popped data slots not yet read plus one listed slot per ready
channel fit the buffer; ``bt_iss_outst`` is the data pushes less the B handshakes (a B only
for a burst awaiting it) and ``bt_iss_free`` the entries not held (one per push, at most
two retires per cycle, a data entry only after its B), which ``ut_wr_btrack`` shows
(``a_outst_ref`` there); a drain ends only while its channel has no slot listed. Checker
``rtl/wr/ut_wr_issue_chk.sv`` (assertions already there); the burst bound at the data port
is also in ``ut_wr_eng_chk`` (AW handshakes less B handshakes) and ``ut_wr_btrack_chk``
(``a_outstanding``).

With SEC-DED ECC in the write engine's queues (each queue a ``ut_fifo_ecc``: check bits
stored beside each entry), the proof reads the ECC FIFO as its contract: the harness's
``dv/formal/ut_wr_issue/ut_fifo_ecc.sv`` (a proof model, never in the design's file lists)
stands in for ``rtl/common/ut_fifo_ecc.sv`` with the same ports: a ``ut_fifo`` of the data
width whose read data is the written data, with ``rd_ce`` and ``rd_ue`` low. That is what
the design's ECC FIFO does with its injection inputs low (the harness ties them low): each
write is encoded and the decoder returns a codeword with no inverted bit unchanged and
with neither flag, ``ut_ecc_fv.a_clean``, proved for every codeword width of these queues'
words (chiplet-io AW entries 103 bits, codewords of 64 and 39; W queue entries 24;
link-bringup 77 bits, 64 and 13; W queue 14: tasks ``w64_pdr``, ``w39_pdr``, ``w24_pdr``,
``w13_pdr``, ``w14_pdr`` of ``ut_ecc``). With the ECC FIFOs in the proof, k-induction did
not close (the free starting state holds words that are not codewords) and the induction
step with a codeword invariant over every entry did not finish in 5 minutes (the solver
must cancel the encoder's and the decoder's XOR trees). The k-induction tasks ``lb_kind``
and ``cio_kind`` prove every property of the table below in both configurations, with the
invariants, on the contract model (6 s and 28 s). A PDR task of the same properties in
link-bringup without the invariants is not a task: it took about 20 minutes in ``.ci/run``
with the ECC FIFOs, 494 s on the contract model on a loaded machine (earlier revisions). The injected and the
corrected paths of these queues (``iss_eng_ce``, ``iss_eng_ue``) are in no proof here; the
directed test ``ecc_wr`` runs them.

.. list-table::
   :header-rows: 1
   :widths: 40 22 22

   * - Property
     - sby form
     - Concurrent SVA in the checker
   * - Bursts in flight: a data burst is pushed only while fewer than WR_BURSTS await
       their B, so they never exceed WR_BURSTS
     - ``a_burst_bound``
     - ``a_pop_entry``
   * - B-tracking entries: a push only while one is free (never below zero), at most
       BT_ENTRIES held
     - ``a_entry_free``
     - ``a_pop_entry``
   * - While a channel is in the latency class a bulk data push leaves one burst and one
       entry
     - ``a_lat_reserve``
     - ``a_lat_reserve_burst``, ``a_lat_reserve_entry``
   * - AW queues: each level within its depth, no write into a full bulk or latency-class
       queue (the request counts the grant in flight against the level of its class)
     - ``a_awq``
     - ``a_aw_levels``, ``a_awb_room``, ``a_awl_room``
   * - Each AW queue is written only by a data pop of its class; a data pop enters the AW
       register or its class's queue
     - ``a_awq_class``
     - ``a_aw_queue_class``, ``a_aw_load_pop``
   * - Latency class first: while a latency-class AW waits (queued or popped) and the AW
       register is free, the AW register loads it (the latency queue's head, else the
       latency-class pop) and takes nothing from the bulk queue
     - ``a_lat_aw_load``
     - ``a_lat_aw_first`` (the class of the AW loaded, the row below; the checker has no
       form of the entry equality)
   * - ... and so the AW loaded is of a latency-class channel: it overtakes bulk AWs
       granted but not yet presented (k-induction tasks only, with the invariant
       ``i_awl_queue``; a PDR run with it was stopped undecided after 6 minutes)
     - ``a_lat_aw_first``
     - ``a_lat_aw_first``
   * - No write into a full W queue (pushed as each AW enters the AW register)
     - ``a_wq``
     - ``a_wq_room``
   * - W read count equals the beats read and not taken, within WOUT_CAP, no write into a
       full W FIFO
     - ``a_wout``
     - ``a_wocc``, ``a_wof_room``

Covers: ``c_lat_overtake`` (a latency-class AW enters the AW register while a bulk AW
waits in its queue), and in link-bringup only ``c_bursts_full``, ``c_awq_full`` (the bulk
queue full behind a presented AW) and ``c_lat_last`` (a latency-class burst takes the last
burst): in chiplet-io they need 15 or more pushes from reset, beyond the cover depth.
Induction invariants (``cio_kind``, ``lb_kind``): the grant register holds a channel that
requested in the previous cycle, each arbiter level's turn holder agrees with its index, the
FIFO levels are within their depths, the popped data slots not yet read are the entries of
the W queue and of the two AW queues, an AW waits in either queue only behind a presented
AW, and the latency-class queue's pointers are on its ring and every entry it holds is of a
latency-class channel (``i_awl_queue``). The W order (W bursts in AW presentation order) is asserted in the checker
(``a_w_order``, a shadow queue of presented AWs) and runs in simulation only; it has no
sby form here.

ut_wr_btrack
~~~~~~~~~~~~

Harness ``dv/formal/ut_wr_btrack/ut_wr_btrack_fv.sv``: the B tracking alone. The pushes
(channel, null, descriptor end, EOP, byte count, pre-code), the B channel and the drains
are free inputs. Contracts: a push only while ``bt_iss_free`` is not zero, a data push only
while fewer than WR_BURSTS data bursts await B (``ut_wr_issue``'s ``a_entry_free`` and
``a_burst_bound``), no push of a draining channel; a B (BID = channel) only for a data
burst pushed in an earlier cycle and not yet answered; a drain ends only after a cycle with
``bt_busy`` of its channel low. The byte count is narrowed to one free bit (the block
stores and forwards it without decoding it). Reference state from the ports: data bursts
and descriptor ends per channel, and one tracked descriptor of a tracked channel (free
constant, the descriptor starting at a push chosen by a free input) with one tracked entry
in it (free choice, the end entry by default); the B handshakes of the channel are given to
its data bursts in push order. Checker ``rtl/wr/ut_wr_btrack_chk.sv``: its model (end of
the file) keeps every channel's entries and B codes in queues and forms the response each
channel's oldest descriptor must give.

.. list-table::
   :header-rows: 1
   :widths: 40 22 22

   * - Property
     - sby form
     - Concurrent SVA in the checker
   * - Order: the tracked descriptor's response comes after the responses of the older
       descriptors of its channel, after its end was pushed and after the B of each of its
       bursts (the oldest outstanding burst of the BID), with its bytes and EOP
     - ``a_trk_closed``, ``a_trk_after_b``, ``a_trk_fields``
     - ``a_rsp_order``
   * - First code: the tracked entry's code (pre-code, else DECERR WR_DECODE, SLVERR or
       EXOKAY WR_SLAVE) when no earlier entry of the descriptor has one; OKAY when no entry
       has one
     - ``a_trk_code``
     - ``a_rsp_first_code``
   * - No response duplicated (only for a descriptor end not yet answered), none of a
       draining channel
     - ``a_rsp_end``
     - ``a_rsp_per_end``, ``a_rsp_no_drain``
   * - Counts: the burst count equals the data bursts awaiting B, within WR_BURSTS; free
       entries within BT_ENTRIES and enough for those bursts; BREADY high after reset
     - ``a_outst_ref``, ``a_free_bound``, ``a_bready``
     - ``a_outstanding``, ``a_entries_add_up``, ``a_push_free``, ``a_bready``
   * - No response lost, counters idle: with no push and no B for BT_ENTRIES + 2 cycles and
       no burst awaiting B, every descriptor end has had its response, every entry is free,
       no burst is counted, no channel is busy
     - ``a_idle``
     - ``a_idle_quiet``

Covers: ``c_trk_code`` (a response with the code of an entry before the end),
``c_trk_late`` (WR_DECODE from the B of a burst before the end), and in link-bringup only
``c_full`` (WR_BURSTS bursts awaiting B) and ``c_idle_after`` (the quiet period reached
after the tracked response).

ut_wr_buf
~~~~~~~~~

Harness ``dv/formal/ut_wr_buf/ut_wr_buf_fv.sv``: the write buffer's slot and credit
counters and the latency reserve of each share (see the write-buffer latency reserve
section of :doc:`units/wr`). With the copy lanes the harness has three writers (ingress,
bulk copy, latency copy: the copy share split into its bulk part and its latency part); a
copy writer allocates only for copy channels of its class; the properties are per part (the
latency copy part never held by a bulk channel), and the covers add both copy writers
allocating in one cycle and the latency copy part full with a slot listed. The writers (allocation, completion), the issue side (pop,
the free at the pop of a null or drop slot, the free after the last W read of a data slot),
QOS.WR_CREDITS and QOS.LAT_CLASS are free inputs; each channel's direction (writer) is a
free constant. Contracts: a writer allocates only while its share has a free slot and the
channel that writer's credit flag, for a channel of its direction, and completes only a
slot of its share that it holds open, with the slot's channel; the issue side pops only a
channel whose list is not empty and frees only popped slots; a channel's credit and class
change only while it holds no slot and allocates none (the QOS shadow is loaded at
STOPPED). The W reads and the slot data are tied off (the RAM
model is read with ``SYNTHESIS`` undefined and left unread). Reference state: the state
(free, open, listed, popped), channel and class at allocation (bulk or latency class) of
each slot, from the strobes. Checker
``rtl/wr/ut_wr_buf_chk.sv``.

.. list-table::
   :header-rows: 1
   :widths: 40 22 22

   * - Property
     - sby form
     - Concurrent SVA in the checker
   * - Credits: per channel, slots held never above QOS.WR_CREDITS
     - ``a_credit``
     - ``a_credit``
   * - ... and equal to the slots allocated and not freed (never below zero)
     - ``a_held_ref``
     - ``a_held_shadow``, ``a_slots_add_up``
   * - Each writer's credit flag is exactly "held below the credit and, for a bulk channel,
       the writer share's bulk slots below the share less its latency reserve" (credit,
       class and counts of the previous cycle: the flag is a flop)
     - ``a_credit_flag`` (per channel and writer)
     - ``a_credit_flag`` (per channel and writer)
   * - Latency reserve: per share, the slots held by bulk channels never exceed the share
       less WBUF_IN_LAT_SLOTS or WBUF_CP_LAT_SLOTS, and a bulk allocation comes only below
       that, so bulk channels never hold the reserved slots
     - ``a_bulk_bound``
     - ``a_bulk_bound``, ``a_bulk_alloc_room``
   * - ... and the design's bulk count equals the reference's
     - ``a_bulk_ref``
     - ``a_bulk_count``
   * - List count is the listed slots; a pop takes a listed slot of its channel; an
       allocation takes a free slot of the writer's share
     - ``a_list_ref``, ``a_pop_listed``, ``a_alloc_free``, ``a_alloc_free_cp``
     - ``a_list_ready``, ``a_pop_listed``, ``a_alloc_ok``
   * - Free count of each share is its free slots
     - ``a_free_ref``
     - ``a_free_shadow``
   * - Idle values: a channel that holds no slot has an empty list, no held count and is
       not busy; with no slot held both free lists are full
     - ``a_idle_chan``, ``a_idle``
     - ``a_list_ready``, ``a_held_shadow``, ``a_idle``

Covers: ``c_credit_full`` (a channel at a credit of 2 with 2 slots held has no credit flag),
``c_two_alloc`` (both writers allocate while two slots are freed), and in link-bringup only
``c_lat_reserve`` (a latency-class channel takes an ingress-share slot while bulk channels
hold all the share less its reserve; in chiplet-io that needs 6 bulk allocations first,
beyond the cover depth) and ``c_share_full`` (a share without a free slot while a list is
ready).

Tasks
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 30 14 12 10

   * - Task
     - Engine
     - Depth
     - Time (s)
     - Result
   * - ut_ingress lb_pdr, cio_pdr
     - abc pdr
     - unbounded
     - 3.5, 30.2
     - PASS
   * - ut_ingress lb_cover, cio_cover
     - smtbmc yices, BMC
     - 12
     - 3.7, 8.6
     - PASS
   * - ut_wr_issue lb_kind, cio_kind
     - smtbmc yices, k-induction
     - 3
     - 6, 28
     - PASS
   * - ut_wr_issue lb_cover, cio_cover
     - smtbmc yices, BMC
     - 24, 10
     - 11.8, 23.5
     - PASS
   * - ut_wr_btrack lb_bmc
     - abc bmc3 (bounded, not a proof)
     - 8
     - 22.0
     - PASS
   * - ut_wr_btrack cio_bmc
     - smtbmc yices, BMC (bounded, not a proof)
     - 6
     - 35.9
     - PASS
   * - ut_wr_btrack lb_cover, cio_cover
     - smtbmc yices, BMC
     - 12, 8
     - 8.4, 38.3
     - PASS
   * - ut_wr_buf lb_bmc
     - abc bmc3 (bounded, not a proof)
     - 8
     - 32.7
     - PASS
   * - ut_wr_buf cio_bmc
     - smtbmc yices, BMC (bounded, not a proof)
     - 4
     - 25.9
     - PASS
   * - ut_wr_buf lb_cover, cio_cover
     - smtbmc yices, BMC
     - 12, 8
     - 10.4, 26.9
     - PASS

What is not proved. The B tracking and the write buffer keep per-channel lists over next
pointers and free lists of indices; PDR in link-bringup did not finish on either harness
(stopped after 25 minutes (B tracking) and 30 minutes (write buffer) on this machine,
which other work loaded), a first k-induction with list invariants (position of each listed slot,
free-list window) did not decide its first step in 10 minutes, and the chiplet-io BMC runs
out of reach beyond a few cycles. Once more, on the committed harnesses, link-bringup PDR of
each was stopped after 50 minutes undecided, and a one-off BMC of the B tracking in
link-bringup (smtbmc yices) checked 10 cycles from reset without a counterexample in 21
minutes and was stopped in its eleventh; none of these runs is part of ``make formal``. So
both are bounded checks: link-bringup 8 cycles from reset, chiplet-io 6 (B tracking) and 4
(write buffer). Within 8 cycles the quiet period of
``a_idle`` (BT_ENTRIES + 2 = 8 cycles in link-bringup, 22 in chiplet-io) is never reached:
the bounded runs do not check ``a_idle`` beyond its empty case (it needs at least 12 cycles
with one burst), and no response lost rests on the checker's
``a_idle_quiet`` in simulation. An unbounded proof of these two blocks needs invariants that
tie the lists to the reference (each listed slot's and entry's position in its channel's
order, the free-list windows holding each free index once, the B order as the data entries
of the retire order, the answered flags and the channel's code as the first code of its
retired entries) and a machine that can run them.

SEC-DED ECC codec
-----------------

ut_ecc
~~~~~~

Harness ``dv/formal/ut_ecc/ut_ecc_fv.sv``: the SEC-DED encoder ``ut_ecc_enc`` and decoder
``ut_ecc_dec`` (REG 0) of one codeword (:doc:`units/common`, "SEC-DED ECC"), with free
data, a free error count (0, 1 or 2) and two free, distinct bit positions anywhere in the
stored word (data or check bits) that invert the encoded word on its way to the decoder.
Tasks (PDR, ``abc pdr``) for the data widths 64 (the (72,64) codeword of every 64-bit
group), 57, 45, 26, 11 and 1 (the shortest codeword the code gives, 5 bits), and 39, 24, 13
and 14 (the last codewords of the write issue's AW and W queue entries, whose ECC FIFOs
the ``ut_wr_issue`` proof reads as their contract).

==============  ==========================================================================
Property        Statement
==============  ==========================================================================
``a_clean``     no error: the data comes out unchanged, neither ``ce`` nor ``ue``
``a_single``    one inverted bit (data or check): the data comes out corrected, ``ce``
                only
``a_double``    two inverted bits: ``ue`` only, never ``ce``; the data comes out as read
                (never "corrected")
``a_valid``     the decoder's valid follows its input (REG 0)
==============  ==========================================================================

Deliberate bugs (script table): ``ce`` without the check-bit hits, and a decoder that does
not apply its correction; each is found by ``a_single`` at every width.
``python3 scripts/formal.py -j 3 ut_ecc`` on revision ``638e23d`` (load 10 to 30 on 8
cores): ``formal: 18 passed, 0 failed`` (the six proofs 2.0 s to 181.5 s, twelve bug runs
1.7 s to 8.9 s). Not proved here: the RAM wrappers, the FIFO, the injection and event cells
(unit bench ``ut_ecc``), and words of several codewords (each codeword is its own instance
of the proved structure).

Inline CRC32C engine
--------------------

ut_crc32c
~~~~~~~~~

Harness ``dv/formal/ut_crc32c/ut_crc32c_fv.sv``: the engine at DW = 64, PARTS = 2, CTX = 2
against a bit-serial CRC32C model written in the harness from the definition (byte by
byte, bit by bit, the true running state per ctx). Beats are free inputs under the input
rules of the interface (count 1..8, contiguous ends, end positions increasing in
1..count, a ctx continued only after an ``in_first`` beat). Properties (``a_valid``,
``a_ctx``, ``a_crc0``, ``a_crc1``): out_valid is the ``in_end`` of the beat 8 cycles
earlier (the documented latency), and with it the ctx, tags and CRCs are the model's.
Covers: ``c_two`` (two results of one beat), ``c_cont`` (a continued short beat with an
end). Task ``bmc`` (``abc bmc3``, depth 11) reaches the results of the first beat after
reset only: any cut of one beat into transfers, one or two ends, short beats, either ctx.
It is a bounded check of one beat, not a proof: the continued segments, the deficit and
the forwarding of later beats are not reached (depth 12 did not finish: ``smtbmc
bitwuzla`` at depth 14 on free data and ``abc bmc3`` at depth 12 stayed in the step of the
second beat's results for minutes); those are checked by the unit bench
(:doc:`units/crc`). The data of each beat is restricted to zero or a single set bit; that
this stands for every data value rests on the results being affine in the data for fixed
controls (XOR networks and control-driven selects), an argument from the RTL, not proved.
Deliberate bugs (script table): the start constant of a later segment taken one byte
further (found, ``a_crc1``); the start constant of a first segment with ``in_first`` one
byte short (found, ``a_crc0``). ``python3 scripts/formal.py -j 2 ut_crc32c`` on revision
``d09811c``:
``formal: 4 passed, 0 failed`` (bmc 40.0 s, cover 7.0 s, the two bug runs 49.7 s and
31.6 s).

Deliberate test bugs
--------------------

Each bug below is a deliberate test bug: ``scripts/formal.py`` applies it to a copy of the
RTL file in ``build/formal/bugs/`` and runs every prove and bmc task of the block on the copy
(or the tasks the script's table names for that bug). Every PDR and bmc task must find a
counterexample. A k-induction task must find one within its depth or fail to close the
induction (status UNKNOWN). Bugs 1 to 33 are those of the blocks above the write engine's
section (first table); bugs 34 to 59 are the write engine's and the ingress port's (second
table); bugs 60 and 61 are those of the one-hot read grant and the landing-buffer status
(third table); bugs 62 to 67 are the rate regulators' (fourth table); bugs 68 and 69 are the
SEC-DED codec's and 70 and 71 the CRC32C engine's (their sections above). The last column
of each table is from the runs its text names; every bug was also run, and found, in
``make formal`` on revision 0fd8341, which gives no figure per bug.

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
       ``i_track_entry``; d8_kind (does not close): ``a_track_head``, ``i_track_entry``;
       d16_kind (does not close): ``a_track_head``, ``i_track_entry``; d32_kind (no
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
     - lb_pdr (counterexample): ``a_elig_exact``; lb_kind (does not close):
       ``a_elig_exact``; cio_kind (does not close): ``a_elig_exact``
   * - 15
     - ut_sched
     - ``lat_res_ok   = (CMP_W'(lbuf_sched_slots.free_lat) > CMP_W'(n_flight) + CMP_W'(HEAD_RESERVE));`` ->
       ``lat_res_ok   = lat_slot_ok;``
     - lb_pdr (counterexample): ``a_elig_exact``; lb_kind (does not close):
       ``a_elig_exact``; cio_kind (does not close): ``a_elig_exact``
   * - 16
     - ut_sched
     - ``lend_ok      = (CMP_W'(lbuf_sched_slots.free_lend) > CMP_W'(n_flight));`` ->
       ``lend_ok      = (lbuf_sched_slots.free_lend != '0);``
     - lb_pdr (counterexample): ``a_grant_eligible``; lb_kind (does not close):
       ``a_elig_exact``; cio_kind (does not close): ``a_elig_exact``
   * - 17
     - ut_sched
     - ``if (lend) pool_ok[c] = pool_ok[c] || lend_ok;`` ->
       ``if (lend) pool_ok[c] = pool_ok[c] || cp_head_ok;``
     - lb_pdr (counterexample): ``a_grant_eligible``; lb_kind (does not close):
       ``a_elig_exact``; cio_kind (does not close): ``a_elig_exact``
   * - 18
     - ut_sched
     - ``lat_ok[c] = lat_res_ok || ((copy[c] || lbuf_sched_lat_head[c]) && lat_slot_ok);``
       -> ``lat_ok[c] = lat_res_ok || lat_slot_ok;``
     - lb_pdr, lb_kind, cio_kind: found in ``make formal`` on 0fd8341 (no assertion recorded
       for this text)
   * - 19
     - ut_sched
     - ``lend    = lend && !copy[c];`` ->
       ``lend    = 1'b1;``
     - lb_pdr (counterexample): ``a_elig_exact``; lb_kind (does not close):
       ``a_elig_exact``; cio_kind (does not close): ``a_elig_exact``
   * - 20
     - ut_sched
     - ``pool_ok[c] = eg_slot_ok || (lbuf_sched_head[c] && eg_head_ok);`` ->
       ``pool_ok[c] = eg_head_ok;``
     - lb_pdr (counterexample): ``a_grant_eligible``; lb_kind (does not close):
       ``a_elig_exact``; cio_kind (does not close): ``a_elig_exact``
   * - 21
     - ut_sched
     - ``pool_ok[c] = cp_slot_ok || (lbuf_sched_cp_head[c] && cp_head_ok);`` ->
       ``pool_ok[c] = cp_slot_ok || (lbuf_sched_head[c] && cp_head_ok);``
     - lb_pdr (counterexample): ``a_elig_exact``; lb_kind (does not close):
       ``a_elig_exact``; cio_kind (does not close): ``a_elig_exact``
   * - 22
     - ut_sched
     - ``copy[c] = (regs_all_cfg[c].dir == DIR_MM2MM);`` ->
       ``copy[c] = 1'b0;``
     - lb_pdr (counterexample): ``a_alloc_head_reserve``; lb_kind (does not close):
       ``a_elig_exact``; cio_kind (does not close): ``a_elig_exact``
   * - 23
     - ut_sched
     - ``room_bulk_ok = (CMP_W'(rd_sched_room) > CMP_W'(n_flight) + rd_reserve);`` ->
       ``room_bulk_ok = (CMP_W'(rd_sched_room) > CMP_W'(n_flight));``
     - lb_pdr (counterexample): ``a_elig_exact``; lb_kind (does not close):
       ``a_elig_exact``; cio_kind (does not close): ``a_elig_exact``
   * - 24
     - ut_sched
     - ``room_ok[c] = room_lat_ok;`` ->
       ``room_ok[c] = room_bulk_ok;``
     - lb_pdr (counterexample): ``a_elig_exact``; lb_kind (does not close):
       ``a_elig_exact``; cio_kind (does not close): ``a_elig_exact``
   * - 25
     - ut_sched
     - ``rd_reserve = lat_any ? CMP_W'(RD_LAT_RESERVE) : '0;`` ->
       ``rd_reserve = '0;``
     - lb_pdr (counterexample): ``a_elig_exact``; lb_kind (does not close):
       ``a_elig_exact``; cio_kind (does not close): ``a_elig_exact``
   * - 26
     - ut_lbuf_pool
     - ``f_lend[v]             = PCNT_W'(LBUF_LEND_SLOTS) - held_v[v][POOL_LENT];`` ->
       ``f_lend[v]             = PCNT_W'(LBUF_LEND_SLOTS);``
     - lb_pdr (counterexample): ``a_unmarked_eg`` (the run recorded with revision 6165bee,
       What was run; ``a_status`` and ``a_unmarked_eg`` in earlier runs)
   * - 27
     - ut_lbuf_pool
     - ``status_v[v].free_lend = (lend_s[v] < room_eg) ? lend_s[v] : room_eg;`` ->
       ``status_v[v].free_lend = lend_s[v];``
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
     - ``held_d[p] = held_p[p] - PCNT_W'(free_valid[2] && (free_pool[2] == pool_e'(p)));``
       -> ``held_d[p] = held_p[p];``
     - lb_pdr (counterexample): ``a_held_count``, ``a_status``
   * - 31
     - ut_lbuf_pool
     - ``status_v[v].free_lat  = (f_lat[v] < room_lat_s) ? f_lat[v] : room_lat_s;`` ->
       ``status_v[v].free_lat  = f_lat[v];``
     - lb_pdr (counterexample): ``a_status``
   * - 32
     - ut_sched_wr
     - ``grant_q <= grant_d;`` ->
       ``grant_q <= grant_d.valid ? grant_d : grant_q;``
     - lb_pdr (counterexample): ``a_grant_requested``; cio_kind (does not close):
       ``a_grant_requested``
   * - 33
     - ut_sched_wr
     - ``if (lat_valid) begin`` ->
       ``if (lat_valid && !lvl_valid[NUM_PRIO-1]) begin``
     - lb_pdr (counterexample): ``a_lat_first``; cio_kind (does not close): ``a_lat_first``

Deliberate test bugs of the write engine and the ingress port (as above: each is applied to
a copy; a bug marked link-bringup only runs in ``lb_bmc`` alone, as its counterexample needs
more cycles than the chiplet-io bounded check has: bugs 57 and 58 need the bulk slots of a
share at the share less its reserve, 6 allocations in chiplet-io, and bug 59 was not caught
within the 4 cycles of ``cio_bmc``). Bug 44 is on the bulk AW queue's room with the grant
in flight, bug 51 on the per-writer credit flag; bugs 55 to 59 are on the latency-class AW
queue, the AW load order and the write buffer's latency reserve. The last column is from the runs
of ``python3 scripts/formal.py -j 3 ut_ingress ut_wr_btrack`` and ``python3
scripts/formal.py -j 3 ut_wr_issue ut_wr_buf`` named in What was run.

.. list-table::
   :header-rows: 1
   :widths: 6 12 36 26

   * - Bug
     - Block
     - Old text -> new text
     - Failing property
   * - 34
     - ut_ingress
     - ``in_entry.bad               = in_open_q ? in_bad_q : tdest_bad;`` ->
       ``in_entry.bad               = tdest_bad;``
     - lb_pdr (counterexample): ``a_discard_rule``, ``a_drop_whole``; cio_pdr (counterexample): ``a_offer_rule``, ``a_route_chan``, ``a_route_discard``
   * - 35
     - ut_ingress
     - ``end else if (beat_q.bad) begin`` ->
       ``end else if (beat_q.bad && !wr_ingr_desc[beat_chan]) begin``
     - lb_pdr (counterexample): ``a_route_chan``, ``a_route_discard``; cio_pdr (counterexample): ``a_no_interleave``, ``a_offer_rule``, ``a_route_chan``, ``a_route_discard``
   * - 36
     - ut_ingress
     - ``route_err_q <= (act == ACT_ROUTE) && !out_open_q;`` ->
       ``route_err_q <= (act == ACT_ROUTE);``
     - lb_pdr (counterexample): ``a_route_pulse``; cio_pdr (counterexample): ``a_route_pulse``
   * - 37
     - ut_ingress
     - ``end else if (regs_all_cfg[beat_chan].drop_mode && !out_open_q) begin`` ->
       ``end else if (regs_all_cfg[beat_chan].drop_mode) begin``
     - lb_pdr (counterexample): ``a_drop_rule``; cio_pdr (counterexample): ``a_drop_rule``
   * - 38
     - ut_ingress
     - ``end else if (out_open_q && out_mode_q == PKT_DROP) begin`` ->
       ``end else if (1'b0) begin``
     - lb_pdr (counterexample): ``a_drop_whole``, ``a_stay_reason``; cio_pdr (counterexample): ``a_drop_whole``, ``a_no_interleave``, ``a_offer_rule``
   * - 39
     - ut_ingress
     - ``assign s_axis_tready = !skid_valid_q;`` ->
       ``assign s_axis_tready = !skid_valid_q && !beat_valid_q;``
     - lb_pdr (counterexample): ``a_tready_reason``; cio_pdr (counterexample): ``a_tready_reason``
   * - 40
     - ut_ingress
     - ``end else if (ctl_all_cmd[beat_chan].drain || (out_open_q && out_mode_q == PKT_DRAIN)) begin`` ->
       ``end else if (ctl_all_cmd[beat_chan].drain) begin``
     - lb_pdr (counterexample): ``a_no_interleave``, ``a_offer_rule``; cio_pdr (counterexample): ``a_no_interleave``, ``a_offer_rule``
   * - 41
     - ut_wr_issue
     - ``&& ((RES_W'(bt_iss_outst) + RES_W'(grant.valid)) < RES_W'(WR_BURSTS));`` ->
       ``&& (RES_W'(bt_iss_outst) < RES_W'(WR_BURSTS));``
     - lb_kind (does not close): ``a_burst_bound``; cio_kind (does not close): ``a_burst_bound``
   * - 42
     - ut_wr_issue
     - ``entry_lat_ok = (RES_W'(bt_iss_free) > RES_W'(grant.valid));`` ->
       ``entry_lat_ok = (bt_iss_free != '0);``
     - lb_kind (does not close): ``a_entry_free``; cio_kind (does not close): ``a_entry_free``
   * - 43
     - ut_wr_issue
     - ``need_bulk = 2'(grant.valid) + (lat_any ? 2'(WR_LAT_RESERVE) : 2'd0);`` ->
       ``need_bulk = 2'(grant.valid);``
     - lb_kind (does not close): ``a_lat_reserve``; cio_kind (does not close): ``a_lat_reserve``
   * - 44
     - ut_wr_issue
     - ``awb_ok = ((AQ_CNT_W'(awb_level) + AQ_CNT_W'(grant.valid)) < AQ_CNT_W'(AWF_DEPTH));`` ->
       ``awb_ok = (AQ_CNT_W'(awb_level) < AQ_CNT_W'(AWF_DEPTH));``
     - lb_kind (does not close): ``a_awq``; cio_kind (does not close): ``a_awq``
   * - 45
     - ut_wr_issue
     - ``wocc_q    <= wocc_q + WOUT_CNT_W'(rd_go) - WOUT_CNT_W'(w_fire);`` ->
       ``wocc_q    <= wocc_q + WOUT_CNT_W'(rd_go);``
     - lb_kind (does not close): ``a_wout``; cio_kind (does not close): ``a_wout``
   * - 46
     - ut_wr_btrack
     - ``fast_code = first_err(acc_q[b_chan],`` -> ``fast_code = first_err(ERR_OK,`` (the
       channel's accumulated code left out of the fast response)
     - lb_bmc (counterexample): ``a_trk_code``; cio_bmc (counterexample): ``a_trk_code``
   * - 47
     - ut_wr_btrack
     - ``rsp_valid_q <= rsp_load && !ctl_all_cmd[rsp_chan].drain;`` ->
       ``rsp_valid_q <= rsp_load;``
     - lb_bmc (counterexample): ``a_rsp_end``; cio_bmc (counterexample): ``a_rsp_end``
   * - 48
     - ut_wr_btrack (link-bringup only)
     - ``b_idx     = dhead_q[b_chan];`` ->
       ``b_idx     = rhead_q[b_chan];``
     - lb_bmc (counterexample): ``a_trk_code``
   * - 49
     - ut_wr_btrack
     - ``outst_q     <= outst_q + BOUT_W'(push_data) - BOUT_W'(b_fire);`` ->
       ``outst_q     <= outst_q + BOUT_W'(push_data);``
     - lb_bmc (counterexample): ``a_outst_ref``; cio_bmc (counterexample): ``a_outst_ref``
   * - 50
     - ut_wr_btrack (link-bringup only)
     - ``hd_ans_d = ans_q[rm_next] || (mark && (b_idx == rm_next));`` ->
       ``hd_ans_d = ans_q[rm_next];``
     - lb_bmc (counterexample): ``a_trk_code``
   * - 51
     - ut_wr_buf
     - ``wcredit_q[w][c] <= (CMP_W'(held_d) < CMP_W'(regs_all_cfg[c].wr_credits))`` ->
       ``wcredit_q[w][c] <= (CMP_W'(held_d) <= CMP_W'(regs_all_cfg[c].wr_credits))``
     - lb_bmc (counterexample): ``a_credit_flag``; cio_bmc (counterexample): ``a_credit_flag``
   * - 52
     - ut_wr_buf (link-bringup only)
     - ``- WBUF_CNT_W'(hold_rm_a) - WBUF_CNT_W'(hold_rm_b);`` ->
       ``- WBUF_CNT_W'(hold_rm_a);``
     - lb_bmc (counterexample): ``a_held_ref``, ``a_idle``, ``a_idle_chan``
   * - 53
     - ut_wr_buf (link-bringup only)
     - ``assign free_b_chan = slot_chan_q[iss_buf_wfree_slot];`` ->
       ``assign free_b_chan = slot_chan_q[iss_buf_free_slot];``
     - lb_bmc (counterexample): ``a_credit``, ``a_held_ref``, ``a_idle_chan``
   * - 54
     - ut_wr_buf (link-bringup only)
     - ``head_d = (cnt_q[c] == ONE) ? add_slot : pop_next;`` ->
       ``head_d = pop_next;``
     - lb_bmc (counterexample): ``a_pop_listed``
   * - 55
     - ut_wr_issue
     - ``awl_ok = ((AQ_CNT_W'(awl_level) + AQ_CNT_W'(grant.valid)) < AQ_CNT_W'(AWL_DEPTH));`` ->
       ``awl_ok = (AQ_CNT_W'(awl_level) < AQ_CNT_W'(AWL_DEPTH));``
     - lb_kind (does not close): ``a_awq``; cio_kind (does not close): ``a_awq``
   * - 56
     - ut_wr_issue
     - ``end else if (pop_lat_data || !awb_rd_valid) begin`` ->
       ``end else if (!awb_rd_valid) begin``
     - lb_kind (does not close): ``a_lat_aw_load``; cio_kind (does not close): ``a_lat_aw_load``
   * - 57
     - ut_wr_buf (link-bringup only)
     - ``assign bulk_room[w] = (bulk_held_d[w] < FREE_CNT_W'(PART_N[w] - LAT_RES[w]));`` ->
       ``assign bulk_room[w] = (bulk_held_d[w] <= FREE_CNT_W'(PART_N[w] - LAT_RES[w]));``
     - lb_bmc (counterexample): ``a_bulk_bound``, ``a_credit_flag`` (recorded with the part
       size written ``SHARE``)
   * - 58
     - ut_wr_buf (link-bringup only)
     - ``&& (regs_all_cfg[c].lat_class || bulk_room[w]);`` ->
       ``&& (regs_all_cfg[c].lat_class || bulk_room[0]);``
     - lb_bmc (counterexample): ``a_credit_flag``
   * - 59
     - ut_wr_buf (link-bringup only)
     - ``assign add = w_alloc[w] && !regs_all_cfg[w_alloc_chan[w]].lat_class;`` ->
       ``assign add = w_alloc[w];``
     - lb_bmc (counterexample): ``a_bulk_ref``

Deliberate test bugs of the one-hot read grant and of the landing-buffer status taken
for each outcome of the drain free (as above: each is applied to a copy). The last column
is from the run of ``python3 scripts/formal.py -j 3 ut_sched ut_lbuf_pool`` named in What
was run; bugs 26, 27, 30 and 31 (first table) are on lines of ``ut_lbuf_pool.sv``.

.. list-table::
   :header-rows: 1
   :widths: 6 12 36 26

   * - Bug
     - Block
     - Old text -> new text
     - Failing property
   * - 60
     - ut_sched
     - ``grant_q.chan_1h  <= win_1h;`` ->
       ``grant_q.chan_1h  <= win_1h & {NUM_CH{grant_d.chan[0]}};``
     - lb_pdr (counterexample): ``a_grant_chan_1h``; lb_kind and cio_kind (do not
       close): ``a_grant_chan_1h``
   * - 61
     - ut_lbuf_pool
     - ``if (free_valid[2]) status_d = status_v[1+int'(free_pool[2])];`` ->
       ``status_d = status_v[1+int'(free_pool[2])];``
     - lb_pdr (counterexample): ``a_status``

Deliberate test bugs of the rate regulators (as above: each is applied to a copy of
``ut_sched_rate.sv`` and runs in the tasks named). The last column is from the run of
``python3 scripts/formal.py ut_sched_rate`` recorded in :doc:`units/sched` with revision
0c2e1a3 (bugs 62 to 65 and 67; that record names the invariants of the three inductions
that do not close together, not per bug); bug 66, the admission by packet's, is found in the
run recorded there with revision 9e88200, which names no assertion.

.. list-table::
   :header-rows: 1
   :widths: 6 12 36 26

   * - Bug
     - Block
     - Old text -> new text (deliberate test bug, on a copy)
     - Result
   * - 62
     - ut_sched_rate
     - ``|| cmd_hit[c]`` -> ``|| 1'b0`` (the read side's pre-pay mask taken out)
     - lb_kind, cio_kind (do not close): ``i_flight_level`` or ``i_ok_level``
   * - 63
     - ut_sched_rate
     - ``|| (wr_rate_ev.pop && (wr_rate_ev.chan == CH_W'(c)))`` -> ``|| 1'b0`` (the write
       side's pop mask taken out)
     - lb_kind, cio_kind (do not close): ``i_flight_level`` or ``i_ok_level``
   * - 64
     - ut_sched_rate
     - ``if (e_sum[c][SUM_W-1]) e_d[c] = '0;`` -> ``if (1'b0) e_d[c] = '0;`` (the refill
       without its saturation)
     - lb_kind, cio_kind (counterexample): ``a_no_underflow``, ``a_pay_held``
   * - 65
     - ut_sched_rate
     - ``&& (e_q[c][RATE_FRAC-1:0] == '0));`` -> ``);`` (the level compare without the
       fraction)
     - lb_kind, cio_kind (do not close): ``i_flight_level`` or ``i_ok_level``
   * - 66
     - ut_sched_rate
     - ``debt_ok[c] = adm_q[c] && (e_q[c][E_W-1-:INT_W] < thr_adm_q[c]);`` -> ``debt_ok[c] =
       (e_q[c][E_W-1-:INT_W] < thr_adm_q[c]);`` (a debt allowed outside an admitted packet)
     - lb_kind, cio_kind: found (no assertion recorded)
   * - 67
     - ut_sched_rate
     - ``if (pre_rd_valid && (pre_rd_chan == k_next)) op_pay = INT_W'(pre_rd_bytes);`` ->
       ``if (1'b0) op_pay = INT_W'(pre_rd_bytes);`` (the refill operand without its own
       pay)
     - lb_win_bmc (counterexample): ``a_window_acct``

What was run
------------

Latest: ``make formal`` in ``.ci/run`` on revision ``16f78c3``, the release RTL of
``fde955d`` (a fresh clone with an empty HOME): ``formal: 238 passed, 0 failed``, 820 s of
formal wall time on 3 cores of a loaded machine (on ``2c64909``, before the mends of
poisoned completion and B-tracking entries, the same count in 429 s; README, Build and
test). The run record gives no figure per task or per bug. By the ``.sby`` files and the
bug table of ``scripts/formal.py``, the script runs 77 tasks (every task listed in the
sections above) and 161 deliberate-bug runs (bugs 1 to 71 in the tasks each names), 238 in
all; ``rtl/``, ``dv/formal`` and ``scripts/formal.py`` are the same at the current revision.
The per-task times in the sections above and in the paragraphs below are from the earlier
runs they name.

Release 1.0: ``make formal`` (``python3 scripts/formal.py``, 8 tasks at a time from
``nproc``) as ``.ci/run`` runs it, on a fresh clone of revision ``ebfd15c``: 61 tasks
(proofs, bounded checks and covers, both configurations where a harness has both) and 135
deliberate-bug runs, ``formal: 196 passed, 0 failed``, 237 s wall time on a machine with no
other work.

The copy lanes (three writers in the write buffer), recorded with revision ``9f75ddc``: ``python3 scripts/formal.py --build <folder> ut_wr_buf`` 4 tasks pass
(lb_bmc, cio_bmc, lb_cover, cio_cover) and its 8 deliberate-bug runs each give a
counterexample (the bug runs on the harness before its cover of three allocations in one
cycle, unreachable with two channels, was replaced); ``ut_wr_issue`` with its bugs:
``formal: 26 passed, 0 failed``; ``ut_sched`` with its bugs: ``formal: 47 passed, 0
failed``; ``ut_lbuf_pool`` with its bugs: ``formal: 9 passed, 0 failed`` (lb_pdr 170.3 s,
lb_cover 156.9 s, 7 bug runs each caught). Not run on that revision: the other blocks,
``make formal`` as a whole.

The one-hot read grant (``seq_grant_t.chan_1h``, ``a_grant_chan_1h`` in the ut_sched
harness, ``i_s1_copy`` comparing the valid bit and the channel) and the landing-buffer
status computed for each outcome of the drain free, recorded with revision ``6165bee``:
``python3 scripts/formal.py -j 3
--build <folder> ut_sched ut_lbuf_pool`` gave ``formal: 56 passed, 0 failed`` in 309.5 s
(7 tasks: ut_lbuf_pool lb_pdr 90.1 s, lb_cover 59.2 s; ut_sched lb_pdr 8.5 s, lb_kind
1.3 s, cio_kind 10.1 s, lb_cover 17.0 s, cio_cover 7.3 s; 49 deliberate-bug runs, bugs 13
to 31, 60 and 61, each caught).

The latency copy order, recorded with revision ``b0d15aa`` (four packet orders in the
harness, ``room_cp`` the fuller copy order's room, two more covers): ``python3 scripts/formal.py --build <folder>
ut_lbuf_pool`` ran lb_pdr (PASS, 634 s), lb_cover (PASS, 429 s, every cover reached) and
the deliberate bugs 26 to 31 in lb_pdr, each giving a counterexample: ``formal: 8 passed,
0 failed``, 2,041 s wall time on a loaded machine. ``ut_sched`` and the other blocks were
not run on that revision (their harnesses and RTL were those of the run below).

Recorded with revision ``43f16d8`` (the write engine with the per-writer credit flags, the
write-buffer latency reserve and the latency-class AW queue; before the latency copy
order), the four harnesses of the section on the
write engine and the ingress port were run by block, three tasks at a time, on a machine
that other builds and layout runs loaded (load average about 25 on 8 processors):
``python3 scripts/formal.py -j 3 ut_ingress ut_wr_btrack`` gave ``formal: 30 passed, 0
failed`` (8 tasks, 22 bug runs) in 230 s, and ``python3 scripts/formal.py -j 3 ut_wr_issue
ut_wr_buf`` gave ``formal: 38 passed, 0 failed`` (9 tasks, 29 bug runs) in 521 s, of which
``ut_wr_issue`` lb_pdr alone took 425 s (33 s on the design before the latency-class AW
queue, on a less loaded machine; the current harness has no PDR task, see the ut_wr_issue
section). The
task times of the Tasks table and the last column of
the second bug table are from these two runs. Two of the four, ut_wr_btrack and ut_wr_buf,
are bounded checks, not proofs (see that section). Then the whole script ran once:
``python3 scripts/formal.py -j 4`` (the command of ``make formal`` with four tasks at a
time) ran 61 tasks and 131 deliberate-bug runs: ``formal: 192 passed, 0 failed``, 976 s
wall time for the task pool (997 s for the whole script, the task listing included), on the
same loaded machine; ``ut_wr_issue`` lb_pdr took 149 s there.

The runs of the scheduler and the landing-slot pools on bounded lending, recorded with
revision ``52abed1``: ``python3
scripts/formal.py ut_sched ut_sched_wr`` gave ``formal: 52 passed, 0 failed`` in 614 s.

The checkers that hold these properties as concurrent SVA (``ut_ingress_chk``,
``ut_wr_issue_chk``, ``ut_wr_btrack_chk``, ``ut_wr_buf_chk``) ran in the top-level tests
of both configurations with ``scripts/run_tests.py --jobs 2 --only``: ``s2mm_`` 54 of 54 passed, ``mm2mm_`` 46 of 46 passed,
``mixed_random`` 6 of 6 passed, ``lat_class_both`` passed in link-bringup and failed in
chiplet-io as the known failure listed in ``dv/known_issues.list`` (the latency-class copy's
AWVALID target of the write side, not one of these checkers: no assertion fired).
The rest of the suite was not run on that revision (``43f16d8``).

Earlier runs, before the write-engine and ingress-port harnesses (recorded up to revision
``a1136c1``):
``python3 scripts/formal.py -j 3`` ran 42 tasks (ut_fifo 17, ut_rr_arb 11, ut_sched 5,
ut_sched_wr 4, ut_reg_slice 3, ut_cdc_handshake 2) and 51 deliberate-bug tasks, three at a
time: ``formal: 93 passed, 0 failed``, 69 s wall time for the whole script; the last column of
the table above is from this run. That run, the ut_sched property table and task times above
and the ut_sched and ut_sched_wr rows of the deliberate-bug table predate the landing-slot
pools, the latency-reserve head rule and the copy path. On the committed design with the copy
path integrated (revision ``3a7210d``), the two scheduler harnesses were run again alone:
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