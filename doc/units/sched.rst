Channel scheduler (sched)
=========================

Function
--------

``ut_sched`` grants one channel per cycle for one read burst. Latency-class channels go
first, round-robin among them; then priority levels 3 to 0, weighted round-robin inside each
level. A channel is eligible only when it has a burst to issue, is not in the sequencer's
pipeline, has a read credit, and read-engine room and a landing slot are left under the
slot reservation rules, counting the grants still in flight.

===============  ==========================================================================
Module           Content
===============  ==========================================================================
ut_sched         grants in flight, resource terms, eligibility, the latency-class arbiter,
                 level select, grant register
ut_sched_wrr     one priority level: a ``ut_rr_arb`` and the weighted turn (four
                 instances)
ut_rr_arb        common round-robin arbiter (five instances: latency class, four levels)
ut_sched_chk     assertions, bound to ``ut_sched``
===============  ==========================================================================

Interfaces
----------

See :doc:`../interfaces` (sequencer, scheduler, completion entries; scheduler inputs).
Inputs: ``regs_all_cfg`` (``prio``, ``weight``, ``lat_class``, ``rd_credits``),
``seq_sched_pending``, ``seq_sched_busy``, ``lbuf_sched_slots`` (``free_bulk``,
``free_lat``), ``lbuf_sched_head``, ``lbuf_sched_held``, ``rd_sched_room``. Output:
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
- read-engine room: ``rd_sched_room - n > 0``;
- landing slot: latency-class channel ``free_lat - n > 0`` (a free slot of the latency
  reserve) or ``free_bulk - n > HEAD_RESERVE`` (a bulk slot outside the head reserve, never
  the last ones: the packer turns to the latency order only at a packet boundary, so the
  bulk head packet must always be able to finish); bulk channel
  ``free_bulk - n > HEAD_RESERVE``, or ``> 0`` when ``lbuf_sched_head[c]``.

For a bulk channel every grant in flight is subtracted, the latency-class ones too: a
latency-class burst whose reserve is already held takes a bulk slot, so subtracting only the
bulk grants could promise the same slot twice.

All terms except ``seq_sched_pending`` come from registered inputs and the scheduler's own
flops. ``seq_sched_pending`` (which carries the acceptance bypass of the sequencer) passes one
AND, the round-robin arbiters and the level select into the grant register.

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
1.3 ns before placement.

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
flight, ``lbuf_sched_held[c]`` plus ``c``'s grants in flight at most ``rd_credits[c]``); and
fairness: a channel that stays eligible while no latency-class channel and no channel of a
higher level is eligible is granted within NUM_CH x 16 x 3 such cycles (every turn ahead of it
takes at most 15 grants, each followed by at most two masked cycles).

Not in this release
-------------------

- Write-side scheduling (write bursts of S2MM and MM2MM) is not built.
