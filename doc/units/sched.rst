Channel scheduler (sched)
=========================

Function
--------

``ut_sched`` grants one channel per cycle for one read burst. Latency-class channels go
first, round-robin among them; then priority levels 3 to 0, weighted round-robin inside each
level. A channel is eligible only when it has a burst to issue, is not in the sequencer's
pipeline, has a read credit, and read-engine room and a landing slot are left under the
reservation rules (landing slots and one read-engine entry for the latency class), counting
the grants still in flight.

``ut_sched_wr`` is the write engine's AW arbiter (section "Write side: AW arbitration"
below): the same order over the channels whose head write-buffer slot is complete. Both
schedulers share the arbitration core ``ut_sched_arb``.

===============  ==========================================================================
Module           Content
===============  ==========================================================================
ut_sched         grants in flight, resource terms, eligibility, grant register
ut_sched_wr      AW arbiter of the write engine: arbitration core and grant register
ut_sched_arb     arbitration core (one instance in each scheduler): the latency-class
                 arbiter, four levels, level select
ut_sched_wrr     one priority level: a ``ut_rr_arb`` and the weighted turn (four
                 instances per core)
ut_rr_arb        common round-robin arbiter (five instances per core: latency class, four
                 levels)
ut_sched_chk     assertions, bound to ``ut_sched``
ut_sched_wr_chk  assertions, bound to ``ut_sched_wr``
===============  ==========================================================================

Interfaces
----------

See :doc:`../interfaces` (sequencer, scheduler, completion entries; scheduler inputs).
Inputs: ``regs_all_cfg`` (``prio``, ``weight``, ``lat_class``, ``rd_credits``),
``seq_sched_pending``, ``seq_sched_busy``, ``lbuf_sched_slots`` (``free_bulk``,
``free_lat``), ``lbuf_sched_head``, ``lbuf_sched_held``, ``rd_sched_room``,
``rd_sched_held``. Output:
``sched_seq_grant`` (registered).

Eligibility
-----------

The landing buffer's and the read engine's counts include every allocation up to the
previous cycle. Not yet in them are the grant in the grant register (allocating in the next
cycle) and the previous grant, which the sequencer's stage 1 holds (allocating in this
cycle); the scheduler keeps a copy of the previous grant for this. With ``n`` the number of
these grants in flight (0 to 2) and ``f[c]`` those of channel ``c``:

- work: ``seq_sched_pending[c]``;
- not masked: ``c`` is not in the grant register and ``seq_sched_busy[c]`` is low;
- read credit: ``lbuf_sched_held[c] + f[c] < rd_credits[c]``;
- read-engine room: latency-class channel ``rd_sched_room - n > 0``; bulk channel
  ``rd_sched_room - n > r`` with ``r`` the reserve not held by latency-class bursts:
  ``r = max(0, RD_LAT_RESERVE - h)`` while at least one channel is in the latency class,
  where ``h`` is the number of latency-class channels with ``rd_sched_held`` set, and
  ``r = 0`` with no channel in the class (``RD_LAT_RESERVE`` = 1 entry in every
  configuration, a constant of ``ut_sched``, checked at elaboration: for one entry ``r`` is
  1 exactly when no latency-class channel holds an entry, so a bit per channel suffices);
- landing slot: latency-class channel ``free_lat - n > 0`` (a free slot of the latency
  reserve) or ``free_bulk - n > HEAD_RESERVE`` (a bulk slot outside the head reserve, never
  the last ones: the packer turns to the latency order only at a packet boundary, so the
  bulk head packet must always be able to finish); bulk channel
  ``free_bulk - n > HEAD_RESERVE``, or ``> 0`` when ``lbuf_sched_head[c]``.

For a bulk channel every grant in flight is subtracted, the latency-class ones too: a
latency-class burst whose reserve is already held takes a bulk slot, so subtracting only the
bulk grants could promise the same slot twice.

The read-engine reserve works like the landing-slot reserve: bulk bursts never take the
read-engine entry of the reserve while no latency-class burst holds one, so a latency-class
burst finds an entry at once and does not wait for a bulk burst to return (in link-bringup,
with 4 reads in flight, it did: up to 44 cycles from the last descriptor beat to the data
read). A latency-class burst may take every entry, including the reserve. While a
latency-class channel holds an entry (``rd_sched_held``: a command queued that is not
cancelled, or a burst outstanding), that entry is the reserve and bulk bursts may take the
last free one, so all ``RD_BURSTS`` entries can be in use (chiplet-io: 30 bulk and 2
latency-class bursts). While a channel is in the latency class, bulk bursts never hold more
than ``RD_BURSTS - RD_LAT_RESERVE`` entries. ``rd_sched_held`` is registered with
``rd_sched_room`` (both from the read engine's counts after the same cycle), so an entry
returned shows in both at once. A latency-class grant in flight is not counted as holding:
it may be dropped, be a null burst, or be cancelled on arrival, and then holds nothing;
until its entry shows in ``rd_sched_held`` (the cycle after its allocation) bulk grants
still leave the reserve, which only delays them. The room is the smaller of the free
AR-queue entries and the free burst entries, and one held bit stands for both: while a
latency-class burst is outstanding, bulk commands may fill the AR queue, and a second
latency-class burst then waits for an AR handshake. The reserve applies only while some
channel is in the latency class (``lat_class`` is a QoS shadow of each channel, loaded while
that channel is stopped): with no such channel, bulk traffic keeps all ``RD_BURSTS``
entries. Its cost, while a channel is in the latency class, is one read in flight of bulk
traffic while the latency class holds no entry: 3 of 4 entries in link-bringup, 31 of 32 in
chiplet-io. A channel that enters the latency class while bulk bursts hold every entry finds
the reserve only after one of them returns.

All terms except ``seq_sched_pending`` come from registered inputs, the configuration and
the scheduler's own flops. ``seq_sched_pending`` (which carries the acceptance bypass of the
sequencer) passes one AND, the round-robin arbiters and the level select into the grant
register.

Order
-----

1. Latency class: a ``ut_rr_arb`` over the eligible latency-class channels; its pointer
   advances at each of its grants. A latency-class channel wins the next grant after it
   becomes eligible, whatever the bulk channels do, unless another latency-class channel is
   eligible in the same cycle (round-robin among them).
2. Levels 3 down to 0 (``prio``), for channels that are not latency class. The highest level
   with a candidate gives the grant.

Inside a level (``ut_sched_wrr``), a channel chosen by the level's round-robin arbiter (whose
pointer then moves past it) holds the turn for max(``weight``, 1) consecutive grants of its
level while it stays ready (work, credit, room, slot). While the holder is masked by its own
pipeline (the two cycles after each of its grants), the level offers no candidate, so the
grants of the turn stay consecutive and the weights give the shares; lower levels may use
those cycles. The turn ends after its last grant, or as soon as the holder is no longer
ready; the arbiter then chooses the next channel after the holder. With weight 0 or 1 the
level is plain round-robin.

A channel is granted at most once every three cycles (grant register, stage 1, then free).
Two saturating channels of one level with weights 3 and 1 receive grants in the pattern
"3 grants of the first, 1 of the second" (4 grants in 9 cycles).

Pipeline and latency
--------------------

``seq_sched_pending`` high in cycle X gives the grant visible in X+1 (one register). The
previous-grant copy is registered from the grant register.

Synthesized for chiplet-io with the OpenROAD-flow-scripts synthesis step on asap7 and timed
at the slow corner before placement (no wire load, inputs at the clock edge), the longest
path was 1.20 ns (grant register to a turn counter), the longest path into the grant register
1.19 ns and the longest from ``seq_sched_pending`` 0.91 ns, against the 2.0 ns period. With
the sequencer's 0.42 ns from the fetcher's offer to ``seq_sched_pending`` (see
:doc:`seq`), the bypass path from the fetcher's output flops to the grant register is about
1.3 ns before placement. These figures are from before the read-engine reserve and the
arbitration core were added; synthesis was not run again. The reserve adds an OR of the
channels' ``lat_class`` bits, an AND-OR of ``lat_class`` and ``rd_sched_held`` (registered)
and one comparison of registered values beside the existing room comparison; the core moves
the arbiters into a submodule without changing their logic.

Flow control
------------

The grant has no ready: the sequencer turns it into at most one command in the next cycle,
or drops it when the channel's context is empty or draining. A dropped grant is counted in
flight for its two cycles, which only delays other grants.

State and storage
-----------------

Flops only: the grant register and the previous grant (reset); per level a turn valid bit,
a one-hot holder, its index and the remaining grants (reset); the arbiters' pointers. In the
synthesis above ``ut_sched`` of chiplet-io had 185 flops.

Error handling, drain, halt and abort
-------------------------------------

The scheduler has no error state and no per-channel command input: a draining or halted
channel stops being granted when the sequencer drops its pending bit (drain) or when its
work ends (halt).

Busy
----

The scheduler has no busy vector: its only per-channel state, the grant register, is covered
by the sequencer (a grant of a channel with no context produces nothing).

Assertions
----------

``ut_sched_chk`` recomputes eligibility from the ports with the rules above and checks that
every grant went to a channel that was eligible in the cycle before; that the next grant
never names a channel in the grant register or in stage 1; that the winner select is one-hot
and matches the grant; that the accounting never goes negative (``free_lat``,
``rd_sched_room`` at least the grants in flight, ``free_bulk`` at least the bulk grants in
flight, ``lbuf_sched_held[c]`` plus ``c``'s grants in flight at most ``rd_credits[c]``); that
a bulk grant in its first visible cycle leaves the read-engine reserve of its decision cycle
(``a_room_reserve``: ``rd_sched_room`` minus the grants in flight at least the reserve of
the cycle before: a drain may turn a latency-class channel's queued commands into cancelled
ones, which lowers ``rd_sched_held`` without a change of the room); that the design's
eligible vector equals the recomputed one (``a_elig_exact``); and
fairness: a channel that stays eligible while no latency-class channel and no channel of a
higher level is eligible is granted within NUM_CH x 16 x 3 such cycles (every turn ahead of it
takes at most 15 grants, each followed by at most two masked cycles).


Write side: AW arbitration
--------------------------

``ut_sched_wr`` chooses, once per cycle, the channel whose head write-buffer slot the write
engine pops next for AW (see :doc:`wr`, "AW and W issue"). It has no resource terms of its
own: the engine decides which channels may be granted.

Ports: ``regs_all_cfg`` (``prio``, ``weight``, ``lat_class``), ``wr_sched_req`` (eligible
now: a complete head slot and the resources it needs, see :doc:`wr`; the engine masks a
channel while it is in ``sched_wr_grant`` and in its pop stage, if that is later),
``wr_sched_ready`` (the same without that mask), output ``sched_wr_grant`` (``grant_t``,
registered). The write engine as built pops in the cycle the grant is visible, so its mask is
the grant register alone.

Order: the arbitration core of the read scheduler (``ut_sched_arb``) with ``wr_sched_req``
as its eligible vector and ``wr_sched_ready`` as its ready vector, so the rules of "Order"
above hold unchanged: latency-class requesters first, round-robin among them, then levels 3
down to 0, inside a level a turn of max(``weight``, 1) consecutive grants while the holder
stays ready; while the holder is masked the level offers no candidate and lower levels may
take the cycle. The AW arbiter works at burst granularity, so a latency-class channel wins
the next AW after its head slot is complete, whatever the bulk channels do.

=====================================================  ======================================
Event                                                  Cycle
=====================================================  ======================================
``wr_sched_req[c]`` high                               X
``sched_wr_grant`` = ``c`` (one cycle)                 X+1
the engine pops ``c``'s head slot (write engine as     X+1
built)
next grant of ``c`` (``wr_sched_req`` again in X+2)    X+3 at the earliest
=====================================================  ======================================

At most one grant per cycle, and only to a channel that requested in the cycle before: the
grant register loads the core's choice every cycle (a cycle without a request loads an
invalid grant). There is no ready: the engine takes every grant. Two channels of one level
with weights 3 and 1 that request whenever they are not masked receive grants in the pattern
"3 of the first, 1 of the second" (30 and 10 of 40 grants in 90 cycles in the bench below).

State: the grant register (``grant_t``, reset) and the core's arbiter pointers and turn
registers (reset). Yosys count after techmap: chiplet-io 125 flops, link-bringup 39. The
longest path is that of the read scheduler's core (``wr_sched_req`` through the arbiters and
the level select into the grant register); the write engine's request logic before it is
the engine's budget. Not synthesized with the timing flow.

No error state, no per-channel command input and no busy vector: a draining channel's slots
are freed by the engine at pop, and the grant register's channel is in the engine's pipeline,
which the engine's busy vector covers.

``ut_sched_wr_chk`` (from the ports, plus the core's one-hot select): every grant names a
channel that requested in the cycle before (``a_grant_requested``) and lies below NUM_CH; a
request implies ready (``a_req_ready``, a check of the engine's vectors); the winner select
is one-hot and names the next grant; a latency-class request makes the next grant a
latency-class grant (``a_lat_first``); fairness by grants (``g_fair[c].a_fair_grants``):
while ``c`` requests without a break, the other latency-class channels take at most
NUM_CH - 1 grants before it (latency class), or the other channels of its level at most
(NUM_CH - 1) x 15 (the turn in progress and one turn of each channel between its holder and
``c``); fairness by cycles (``g_fair[c].a_fair_cycles``): ``c`` is granted within NUM_CH x 16
x 3 cycles in which it requests and no latency-class or higher-level channel requests, given
the engine's mask of two cycles after each grant (a longer mask is reported).

What was run
------------

Read-engine reserve (``ut_sched``, ``ut_sched_chk``, formal harness): the SymbiYosys tasks of
``dv/formal/ut_sched`` (lb_pdr, lb_kind, cio_kind, lb_cover, cio_cover) pass with the reserve
in the reference eligibility (``a_grant_eligible``), a new allocation property
(``a_alloc_room_reserve``: a bulk burst allocates only with more than the reserve free) and
two induction invariants (``i_alloc_room``, ``i_next_room``); covers ``c_room_last_lat`` (a
latency-class burst takes the last entry) and ``c_room_last_bulk`` (a bulk burst takes the
last entry outside the reserve) are reached in link-bringup. On broken copies, the bulk room
compared without the reserve fails ``a_alloc_room_reserve`` (lb_pdr) and no longer closes
lb_kind and cio_kind (``a_grant_eligible``); the latency class held to the bulk rule fails
``a_lat_first`` in all three prove tasks. Top-level tests with the checkers, both
configurations, seed list of ``dv/tests/tests.list``: ``perf_`` (all five), ``qos_share``,
``mm2s_random`` and ``mm2s_all_channels`` pass (26 runs). ``perf_lat_class`` in
link-bringup: last descriptor beat to the first data read 4 cycles in each of the 10 samples
(before the reserve: 4, 32, 4, 4, 4, 31, 4, 4, 44 and 4 cycles, worst 44); chiplet-io 4
cycles in every sample, before and after. ``perf_egress`` (no channel in the latency class):
1,024 beats in 1,025 cycles in chiplet-io and 1,024 beats in 6,821 cycles in link-bringup,
both as before. A first version that kept the reserve with no channel in the latency class
gave 9,184 cycles in link-bringup ``perf_egress`` (3 reads in flight instead of 4) and failed
``qos_share`` in link-bringup (weights 3 and 1 gave 15 and 9 of 24 reads: the read-engine
room ended turns early; read credit 2 gave equal shares: the 3 entries, not the credit, were
the limit); hence the condition on the latency class.

Reserve not held by the latency class (``rd_sched_held`` from the read engine, ``ut_sched``,
``ut_sched_chk``, formal harness): with the reserve kept whenever a channel was in the
latency class, ``cov_inflight`` in chiplet-io failed with at most 31 read bursts in flight
(its 30 bulk and 2 latency-class bursts should fill the 32 entries); a copy of the new
design with that former rule put back fails the same test (seed 1) on ``a_elig_exact`` of
``ut_sched_chk``. The harness now also models which entries latency-class bursts use (one
entry of each class may be freed per cycle) and takes ``rd_sched_held`` free, a
latency-class channel marked only while latency-class bursts use entries. The five
SymbiYosys tasks pass with, added: ``a_elig_exact`` (the design's eligible vector equals the
recomputed one, both directions), ``a_bulk_room`` (while a channel is in the latency class,
bulk bursts never use more than ``RD_BURSTS - RD_LAT_RESERVE`` entries),
``a_alloc_room_reserve`` on the reserve of the grant's decision cycle, the invariants
``i_res`` and ``i_bulk_room``, and the cover ``c_room_last_bulk_held`` (a bulk burst takes
the last entry while the latency class holds one; reached in link-bringup). Broken copies,
made and run the way the formal script does (every prove task, this harness): the four
``ut_sched`` bugs of the script's list and two more (the reserve kept whatever the latency
class holds; bulk channels' held bits counted as the latency class's) each fail
``a_elig_exact`` in lb_pdr (counterexample) and fail or no longer close in lb_kind and
cio_kind. With ``a_elig_exact`` taken out of a private copy of the harness, the bulk room
compared without the reserve still fails ``a_alloc_room_reserve`` (lb_pdr), the latency
class held to the bulk rule ``a_lat_first``, and the bulk held bits counted
``a_grant_eligible``; the reserve kept whatever the latency class holds is then found by no
property (it only withholds grants). Top-level tests, both configurations, the seeds of the
test lists, with the checkers, on the committed design with this scheduler and read engine
and the new port connected: ``cov_inflight`` (6 runs, 32 read bursts in flight in every
chiplet-io round, 4 in link-bringup), ``qos_share`` (2), ``perf_`` (12, including
``perf_lat_class``: worst 4 cycles from the last descriptor beat to the data read in both
configurations; ``perf_egress`` 1,025 and 6,821 cycles as before), ``lat_class_lb`` (2;
link-bringup worst 4 cycles, 3 bursts of the other channel in flight), ``mm2s_random`` (6),
``mm2s_all_channels`` (6) and ``burst_limits`` (6): all pass.

AW arbiter (``ut_sched_wr``, ``ut_sched_wr_chk``): Verilator ``-Wall`` and slang lint of the
scheduler files alone, both configurations, clean; Yosys elaboration alone: no latch, no
combinational loop. A private bench (not part of the project's suite) compared the grant in
every cycle with a behavioural model of the order above, with the engine's two-cycle mask,
random requests, random priorities, weights (0 to 15) and latency-class members, and reset
between configurations: 20 phases of 3,000 cycles plus the weights-3-and-1 case, seeds 1 to
6, both configurations, with the checkers bound: no mismatch, no assertion. Injected faults
(levels searched from 0 up, a grant register that holds its last grant, the level arbiter
advanced during a turn, turns of one grant) were detected by the model comparison. SymbiYosys
(``dv/formal/ut_sched_wr``, the write engine as free inputs: ready free, request = ready minus
a free mask, free constant configuration): lb_pdr (PDR, link-bringup) proves that every grant
names a requester of the cycle before, the one-hot select, latency class first and the
grant-count fairness bound of a tracked channel; cio_kind (k-induction, depth 3, chiplet-io)
proves the first three; lb_cover and cio_cover reach a wait of a full turn of 15 peer grants
and, in the latency class, of NUM_CH - 1 grants. PDR with the fairness bound on chiplet-io
had not finished after 15 minutes and is not a task. On a broken copy whose grant register
holds its last grant, lb_pdr and cio_kind fail (``a_grant_requested``); with the level
arbiter advanced during a turn, lb_pdr fails ``a_fair_grants``. The arbiter is not yet in the
top level: no top-level test has run it.
