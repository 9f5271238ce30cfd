Channel scheduler (sched)
=========================

Function
--------

``ut_sched`` grants one channel per cycle for one read burst. Latency-class channels go
first, round-robin among them; then priority levels 3 to 0, weighted round-robin inside each
level. A channel is eligible only when it has a burst to issue, is not in the sequencer's
pipeline, has a read credit, and read-engine room and a landing slot of its pool are left
under the reservation rules (the latency reserve, keeping its last slots for the head of the
egress latency order, and one read-engine entry for the latency class; the egress pool for
MM2S and the copy pool for MM2MM channels, each keeping its last slots for the head of its
consumer's order; up to ``LBUF_LEND_SLOTS`` of the copy pool lent to MM2S while no channel
is MM2MM; every rule capped by the room of the packet order it pushes into), counting the
grants still in flight.

``ut_sched_wr`` is the write engine's AW arbiter (section "Write side: AW arbitration"
below): the same order over the channels whose head write-buffer slot is complete. Both
schedulers share the arbitration core ``ut_sched_arb``.

=================  ==========================================================================
Module             Content
=================  ==========================================================================
ut_sched           grants in flight, resource terms, eligibility, grant register
ut_sched_wr        AW arbiter of the write engine: arbitration core and grant register
ut_sched_arb       arbitration core (one instance in each scheduler): the latency-class
                   arbiter, four levels, level select
ut_sched_wrr       one priority level: a ``ut_rr_arb`` and the weighted turn (four
                   instances per core)
ut_rr_arb          common round-robin arbiter (five instances per core: latency class, four
                   levels)
ut_sched_rate      per-channel token-bucket rate regulators (section "Rate regulators"),
                   instanced in ``ut_dma_top``: the read scheduler's and the AW arbiter's
                   regulator outputs, the events of the rate counters
ut_sched_chk       assertions, bound to ``ut_sched``
ut_sched_wr_chk    assertions, bound to ``ut_sched_wr``
ut_sched_rate_chk  assertions, bound to ``ut_sched_rate``
=================  ==========================================================================

Interfaces
----------

See :doc:`../interfaces` (sequencer, scheduler, completion entries; scheduler inputs).
Inputs: ``regs_all_cfg`` (``dir``, ``prio``, ``weight``, ``lat_class``, ``rd_credits``),
``seq_sched_pending``, ``seq_sched_busy``, ``lbuf_sched_slots`` (``free_lat``,
``free_bulk`` of the egress pool, ``free_copy`` of the copy pool, ``free_lend`` the copy-pool
slots egress may still borrow), ``lbuf_sched_head``
(head of the egress order), ``lbuf_sched_lat_head`` (head of the egress latency order),
``lbuf_sched_cp_head`` (one mark for the heads of the bulk and latency copy orders),
``lbuf_sched_held``, ``rd_sched_room``, ``rate_sched_ok`` (the rate regulators, section
"Rate regulators"). Output:
``sched_seq_grant`` (registered: valid, the channel number and its one-hot copy
``chan_1h``, zero without a grant; the one-hot copy is the arbiter's one-hot winner,
registered beside the number, and the sequencer's stage 1 selects the granted context with
it; asserted equal to the number in ``ut_sched_chk`` and proved in the formal harness,
``a_grant_chan_1h``).

Eligibility
-----------

The landing buffer's and the read engine's counts include every allocation up to the
previous cycle. Not yet in them are the grant in the grant register (allocating in the next
cycle) and the previous grant, which the sequencer's stage 1 holds (allocating in this
cycle); the scheduler keeps a copy of the previous grant for this. With ``n`` the number of
these grants in flight (0 to 2) and ``f[c]`` those of channel ``c``:

- work: ``seq_sched_pending[c]``;
- rate: ``rate_sched_ok[c]`` (high for every channel whose regulator is off);
- not masked: ``c`` is not in the grant register and ``seq_sched_busy[c]`` is low;
- read credit: ``lbuf_sched_held[c] + f[c] < rd_credits[c]``;
- read-engine room: latency-class channel ``rd_sched_room - n > 0``; bulk channel
  ``rd_sched_room - n > r`` with ``r = RD_LAT_RESERVE`` while at least one channel is in the
  latency class, whatever the latency-class bursts hold, and ``r = 0`` with no channel in the
  class (``RD_LAT_RESERVE`` = 1 entry in every configuration, a constant of ``ut_sched``,
  checked at elaboration);
- landing slot, by pool (:doc:`../interfaces`, copy path). The pool of a channel is the
  copy pool (``free_copy``, head mark ``lbuf_sched_cp_head[c]``) when ``dir`` is MM2MM and
  the egress pool (``free_bulk``, head mark ``lbuf_sched_head[c]``) otherwise. The pool's
  rule: ``free - n > HEAD_RESERVE``, or ``free - n > 0`` when the channel's head mark is
  set. While no channel is MM2MM (``lend``, an AND over the directions) an MM2S channel
  also passes with a copy-pool slot egress may still borrow, ``free_lend - n > 0``, marked
  or not (below). A bulk channel needs its pool's rule; a
  latency-class channel needs a slot of the latency reserve under the reserve's head rule,
  ``free_lat - n > HEAD_RESERVE`` or
  ``free_lat - n > 0`` when ``lbuf_sched_lat_head[c]`` marks it (MM2S channels) or when ``c``
  is MM2MM (a latency-class copy), or else its pool's rule. The reserve's last slots are
  thus kept from younger egress latency-class packets for the packet at the head of the
  egress latency order, which the egress consumer is in or reaches next, so a younger
  egress packet cannot hold the reserve while the head packet waits (:doc:`lbuf`,
  landing-slot pools). A latency-class copy may take them: the latency copy lane frees its
  slot as the data lands, without waiting for egress, so the egress head waits for it at
  most as long as for a burst in flight, and the latency arbiter's round robin gives the head
  packet's channel a freed slot within one turn of the latency class. With ``LAT_SLOTS`` = 1
  (link-bringup) this is the only way a latency-class copy gets the reserve; without it, it
  would wait for the copy pool, whose last slot a bulk copy descriptor holding the copy mark
  keeps while it issues (20,149 to 80,425 cycles behind a 64 KiB bulk copy in
  ``lat_copy_preempt`` on a design without the rule). The landing buffer charges a latency-class copy burst to the
  reserve when it has more than ``HEAD_RESERVE`` free slots, or at least one and the copy
  pool has no more than ``HEAD_RESERVE`` free (:doc:`lbuf`, landing-slot pools): a burst
  granted on any reserve slot finds one, or a copy-pool slot outside its head reserve. A
  lone latency-class channel is marked before its packet's first burst too (the mark names
  the last pusher of an empty latency order), so its single-beat descriptor may take any
  reserve slot: with ``LAT_SLOTS`` = 1 in link-bringup, only marked bursts use the reserve.
  An
  egress latency-class packet is in the latency order and never at the head of the bulk
  egress order, so its channel's ``lbuf_sched_head`` bit is never set and it never takes the
  last egress slots (the packer turns to the latency order only at a packet boundary, so
  the bulk head packet must always be able to finish); a latency-class copy descriptor is in
  the latency copy order and may hold the copy mark, which covers both copy orders (its
  holder keeps it until its last burst, :doc:`lbuf`), and then takes the last copy slots as
  a bulk copy head does; it may also take any free reserve slot (above).

Lending is bounded: egress bursts may hold at most ``LBUF_LEND_SLOTS = LBUF_CP_SLOTS -
(HEAD_RESERVE + 1)`` copy-pool slots (chiplet-io 8 of 10, link-bringup 2 of 4), so the copy
pool's head reserve and one slot more stay free for a channel that becomes MM2MM, whatever a
stalled egress sink holds. ``free_lend`` (landing buffer status) is the smaller of the slots
egress may still borrow and the copy pool's free slots, capped by the egress orders' room;
the rule ``free_lend - n > 0`` needs no head mark (the copy pool's head reserve is for the
copy order's head, and while lending there is no copy channel). The landing buffer charges
an egress burst without the head mark to the copy pool whenever the egress pool has no more
than ``HEAD_RESERVE`` free slots and a slot may be lent (:doc:`lbuf`, landing-slot pools); a
burst granted on ``free_lend`` finds one at its allocation (the rule counts every allocation
before it), so it never falls back to the egress pool's last slots. Those stay free or held
by the egress head packet (or by a former head the consumer is finishing), which is what
deadlock freedom needs, also after lending stops. The stated bound, with the egress sink
stalled and every lent slot held: a channel that becomes MM2MM issues its first copy read AR
within 16 cycles of the last R beat of its descriptor on the descriptor port (its first burst
needs ``free_copy - n > HEAD_RESERVE``, which the ``HEAD_RESERVE + 1`` slots never lent give;
:doc:`lbuf`, lending, gives the reasoning). The cost: the egress path holds at most 30 slots
in chiplet-io (20 of the egress pool, 8 lent, 2 of the reserve), so at most 30 read bursts
are in flight with MM2S traffic alone (it held 32 with the whole copy pool lent).

Every grant in flight is subtracted from every pool's count, the latency-class ones and
those of the other consumer too (``n`` counts them all): a latency-class burst whose reserve
is already taken takes a slot of its consumer's pool, so subtracting only that pool's bulk
grants could promise the same slot twice. Subtracting the other consumer's grants as well
costs at most two slots of margin for two cycles and keeps one count ``n`` for all rules.
The pool terms are six comparisons of registered counts with ``n`` (each of the three pools
with and without the head reserve), computed once; per channel the direction selects the
pool's pair and the head mark, and ``lend`` and the latency head mark add an AND-OR beside
the existing credit and room terms.

The read-engine reserve works like the landing-slot reserve: while any channel is in the
latency class, bulk bursts never take the last ``RD_LAT_RESERVE`` free entry, whatever the
latency-class bursts hold, so bulk bursts never hold more than ``RD_BURSTS -
RD_LAT_RESERVE`` entries and a channel that joins the latency class finds an entry at once
unless latency-class bursts hold every free one; it does not wait for a bulk burst to return
(in link-bringup, with 4 reads in flight and no reserve, it did: up to 44 cycles from the
last descriptor beat to the data read). A latency-class burst may take every entry,
including the reserve. The room is the smaller of the free AR-queue entries and the free
burst entries, and the reserve applies to both: bulk commands never fill the AR queue's
last entry either while a channel is in the latency class (a second latency-class burst may
still wait for an AR handshake behind the first). The reserve applies only while some
channel is in the latency class (``lat_class`` is a QoS shadow of each channel, loaded while
that channel is stopped): with no such channel, bulk traffic keeps all ``RD_BURSTS``
entries. Its cost, while a channel is in the latency class, is one read in flight of bulk
traffic: 3 of 4 entries in link-bringup, 31 of 32 in chiplet-io. The reserve is kept even
while a latency-class burst holds an entry: giving it to bulk bursts then (from a
per-channel held vector of the read engine, ``rd_sched_held``) would let a channel that
joins the latency class find every entry taken and wait for a return. The read engine
exports ``rd_sched_held`` for verification; the scheduler does not read it.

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
channels' ``lat_class`` bits and one comparison of registered values beside the existing
room comparison, and the bounded lending one comparison of the registered ``free_lend``; the core moves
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
and matches the grant; that the accounting never goes negative (the three pools together at
least the grants in flight; ``free_lat`` plus ``free_bulk`` at least the egress channels'
grants in flight and ``free_lat`` plus ``free_copy`` at least the copy channels'; ``free_bulk``
at least the bulk egress grants in flight and ``free_copy`` at least the bulk copy grants;
each pool's count at most its size; ``rd_sched_room`` at least the grants in flight;
while the copy pool is lent (or was, in the decision cycle of a grant in flight) the egress
counts include ``free_copy``; the head marks as the pool rules take them, at most one per
order (``a_lat_head_mark`` for the latency mark, which may stay on a channel whose class or
direction changed while it was stopped and is read only for latency-class MM2S channels),
``lbuf_sched_head`` only on a bulk MM2S channel and ``lbuf_sched_cp_head`` only on an MM2MM channel
(``a_head_marks``, an assertion on the landing buffer's outputs);
``lbuf_sched_held[c]`` plus ``c``'s grants in flight at most ``rd_credits[c]``); that
a bulk grant in its first visible cycle leaves the read-engine reserve of its decision cycle
(``a_room_reserve``: ``rd_sched_room`` minus the grants in flight at least the reserve of
the cycle before, whatever the latency class holds); that the design's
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

MM2MM channels take part exactly as S2MM channels: the engine's request vector has one bit
per channel, whose head slot may have been filled by the ingress writer or by the copy
writer (a channel has one direction), and the arbiter reads no direction. So the rule "the
latency class also wins the next AW burst boundary on the write side" holds for copy and
S2MM traffic together: while a latency-class channel requests, the next grant goes to a
latency-class channel (``a_lat_first`` of ``ut_sched_wr_chk``, proved by the ``lb_pdr`` and
``cio_kind`` tasks below with a free request vector, so for any mix of directions). The
request vector is the engine's: a channel requests only when its head slot is complete and
the resources it needs are free, and the engine's write-side latency reserve makes a bulk
data burst need strictly more than a latency-class one. So a latency-class channel with a
complete data head slot and room in the latency-class AW queue requests whenever a bulk
data burst could, and by ``a_lat_first`` no bulk burst is granted ahead of it; the rule,
its exceptions (the latency class's own bursts holding the last entry or filling the
latency-class AW queue) and ``a_lat_ahead`` are stated in :doc:`wr` (AW and W issue, AW
queues and overtaking), with the reasons and the cost of the reserve.

Overtaking after the grant. The grant order is not the order on the bus: behind the AW
register the engine keeps a bulk AW queue and a latency-class AW queue, and the AW register
loads the latency-class queue (or a latency-class pop) first (:doc:`wr`, AW queues and
overtaking). So a latency-class burst overtakes the bulk bursts that were granted before its
slot was complete but are not yet presented on the AW channel; it waits only for the AW
already in the AW register. The W order is fixed when each AW enters the AW register, so W
follows the AW presentation order as AXI4 requires. The arbiter and its harness are
unchanged by this: the overtaking is in the engine's AW queues, after the grant, and is
asserted in ``ut_wr_issue_chk`` (``a_lat_aw_first``, ``a_lat_aw_wait``, ``a_w_order``), in
simulation. Before its slot is complete a latency-class burst takes a write-buffer slot from
its share's latency reserve (:doc:`wr`, write buffer).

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

Run with the write-side latency reserve (the arbiter itself is unchanged): ``python3
scripts/formal.py ut_sched_wr`` (in a separate build folder): the four tasks pass, and the two
deliberate bugs of the script's list for this block are found in both prove tasks
(``formal: 8 passed, 0 failed``); the new one puts level 3 ahead of the latency class in the
core's level select (``ut_sched_arb``) and fails ``a_lat_first`` in lb_pdr (counterexample)
and cio_kind (no longer closes). The engine side of the order (:doc:`wr`, AW queues and
overtaking) is not in this harness, whose request vector is free: it is asserted by
``a_lat_ahead`` of ``ut_wr_issue_chk`` and was run in simulation only.

Rate regulators
---------------

``ut_sched_rate`` holds one token bucket per channel. Its configuration is RATE_CTRL.EN,
RATE and RATE_DEPTH of the channel page (:doc:`../registers`, rate regulator registers). A
channel's bucket regulates one side: the read bursts of an MM2S or MM2MM channel
(``rate_sched_ok``, an eligibility term of ``ut_sched``) and the write bursts of an S2MM
channel (``rate_wr_ok``, a request term of the AW arbiter in ``ut_wr_issue``); a channel's
direction is a shadow, so each bucket has one payer at a time. The write bursts of an MM2MM
channel are not regulated and do not pay; its fill descriptors are (``rate_fill_ok``, a pick
term of its copy lane's fill generator ``ut_fill_gen``, section "Fills" below).

Units and representation. Amounts are in units of 2**-20 byte (``RATE_FRAC`` = 20 fraction
bits, RATE's format). The bucket keeps its empty room ``E = D - L`` (``D`` the depth, ``L``
the level, ``0 <= E < D + RATE_DEBT``: the level may go below zero by less than
``RATE_DEBT``, below), 41 bits (21 integer bits for ``D + RATE_DEBT < 2**21``, 20 fraction
bits). ``B`` is BURST_BYTES, the largest burst of any channel (512 bytes in chiplet-io, 32 in
link-bringup); the register bank keeps ``D >= B`` and gives the regulator ``THR = D - B``
(20 bits, computed when the depth copy loads).

Admission by packet. On the read side the regulator admits a packet, not a burst: an MM2S
packet (from the burst with ``pkt_first`` to the one with ``pkt_last``, which may span the
descriptors of a gather chain) or one MM2MM descriptor (each copy descriptor is its own
packet, ``pkt_last`` on its last burst). A per-channel flag ``adm[c]`` records an admitted
packet: set by a read command of ``c`` without ``pkt_last``, cleared by one with it and while
the bucket is held full (a drained packet never shows its last burst). A burst of ``c`` is
eligible on its regulated side only when no burst of ``c`` is between its grant and its pay
(below) and

- a first burst (``adm[c]`` clear; every S2MM write burst): the bucket holds the largest
  burst the channel can issue, ``L >= B`` (``E <= THR x 2**20``);
- a later burst of an admitted packet (``adm[c]`` set): ``L > B - RATE_DEBT`` (``E < (THR +
  RATE_DEBT) x 2**20``; ``THR + RATE_DEBT`` is a per-channel register loaded while the
  bucket is held full). ``RATE_DEBT`` = 16 x BURST_BYTES, a constant of ``ut_sched_rate``
  (8,192 bytes in chiplet-io, 512 in link-bringup).

Each burst pays its actual bytes ``b`` (``0 <= b <= B``: the read burst's
``rd_cmd_t.bytes``, a null burst 0; the popped write slot's bytes) when they are known, in
the pay stage. Grants that the sequencer drops pay nothing. So a first burst pays from a
level of at least ``B >= b``, and a later burst leaves the level above ``-RATE_DEBT``: a
packet started on the bucket's tokens runs at the full rate into a debt of less than
``RATE_DEBT`` (for a packet of ``P`` bytes, at most ``P - B`` below zero), and the next
packet's first burst waits until the debt is repaid and the bucket holds ``B`` again. A
packet of at most 17 bursts is never held between its bursts; a longer one is held burst by
burst once the level reaches ``B - RATE_DEBT``. The counters count what is paid, so
CNT_RATE_BYTES stays exact, and the rate is the regulated one in the long run (Bounds). A channel whose regulator is off (EN = 0) is never held
(its output is high) and its bucket stays full; its bursts still count in CNT_RATE_BYTES.

Update (pay stage, one cycle, per channel; in priority order):

- the bucket is held full (``E := 0``) while ``fill[c]``: EN's copy 0, or the channel
  STOPPED (and the cycle after);
- refill: one channel per cycle, ``k`` counting 0 to NUM_CH - 1 (NUM_CH is a power of two,
  checked at elaboration); channel ``k`` gets ``E := max(0, E + op)`` with ``op = p x 2**20 -
  NUM_CH x r``, ``r`` the channel's RATE and ``p`` the bytes it pays in this cycle (0 when it
  does not pay). ``op`` is computed in the cycle before (the refill counter, the RATE
  multiplexer by ``k + 1`` and the pre-pay inputs of that cycle), so the stage is one 42-bit
  add and a saturation on its sign. Paying before filling, ``L := min(D, L - p + NUM_CH x
  r)``, is the order the bounds below use.
- pay, any other channel: ``E_int := E_int + p`` on the 21 integer bits (no fraction, no
  saturation: ``E + p x 2**20 < (D + RATE_DEBT) x 2**20`` by the rules above). A read pay and a write pay
  in one cycle name different channels (a channel has one direction; asserted).

Pipeline (cycles in which a value is visible; the same for both sides):

=====  ===================================================================================
Cycle  Read side (``ut_sched``) and write side (AW arbiter in ``ut_wr_issue``)
=====  ===================================================================================
X      ``rate_sched_ok[c]`` (resp. ``rate_wr_ok[c]``) high; ``c`` wins the arbiter
X+1    grant register names ``c`` (``sched_seq_grant``; the AW grant register, the engine's
       pop stage, ``wr_rate_ev.pop``); both arbiters mask ``c`` here themselves
X+2    pre-pay: ``seq_rd_valid`` with ``seq_rd_cmd`` of ``c`` (``b`` bytes); on the write
       side the regulator's register of ``wr_rate_ev`` (data pop, ``b`` bytes)
X+3    pay stage: the bucket of ``c`` takes ``b`` (above)
X+4    the bucket holds the paid level; the compare ``E <= THR x 2**20`` (registered)
X+5    ``rate_*_ok[c]`` from the paid level
=====  ===================================================================================

The output of a channel is low in X+2, X+3 and X+4 (the regulator sees the grant or the
pop in X+1, the pre-pay in X+2 and the pay in X+3), so each decision reads a level that
includes every earlier pay of the channel. The cost: a regulated channel is granted at most
once every five cycles on either side (an unregulated one every three cycles on the read
side, every two on the write side); with bursts of BURST_BYTES that is 102 bytes per cycle
in chiplet-io, above the port, and 6.4 bytes per cycle (80 % of the port) in link-bringup.
Those cycles count in CNT_RATE_HELD when the channel has a burst waiting.

Timing: every stage has at most one add or compare of at most 43 bits: the ``op``
precompute (a 16:1 RATE multiplexer by the refill counter, a shift and a 42-bit subtract), the
refill add with its sign saturation, the per-channel 21-bit pay adds, the per-channel 21-bit
compares of ``E`` with ``THR`` (and the zero test of the fraction) and with the registered
``THR + RATE_DEBT`` (its add is in the cycle before, while the bucket is held full), and the
output AND-OR with the admission flag and the pay masks; the outputs come from flops. No divide, no multiply (NUM_CH x ``r`` is a shift).
The regulator reads ``seq_sched_pending`` (the sequencer's bypass) only into the flop of the
held counter's event. State: per channel ``E`` (40 bits) and the two output bits; the refill
counter; ``op`` (43 bits); the pre-pay and pay registers of each side; the event registers;
per channel the admission flag and ``THR + RATE_DEBT`` (21 bits). Yosys synth of the module
alone (chiplet-io) gave 711 flops before admission by packet; not run again (the flag, the
register and the wider ``E`` add about 370).

Bounds. With ``L`` the level and pays taken in the pay stage:

- Above ``-RATE_DEBT``, never above the depth, no overflow: ``0 <= E < (D + RATE_DEBT) x
  2**20 < 2**41`` in every cycle. A decision in cycle X reads the compare of the level in X -
  1, and the masks guarantee that every earlier pay of the channel (and every read command,
  hence ``adm[c]``) is in that level; between X - 1 and the pay stage X + 3 the level only
  rises (refills, fill). So at the pay ``L >= B >= b`` for a first burst, ``L > B -
  RATE_DEBT >= b - RATE_DEBT`` for a later one.
- Depth bound over every window: in cycles ``t1`` to ``t2 - 1`` (``T = t2 - t1``), the
  bytes paid are ``L(t1) - L(t2) + refills - cut``, with ``refills`` at most NUM_CH x ``r``
  x ceil(T / NUM_CH) (one refill of the channel every NUM_CH cycles) and ``cut >= 0`` (refill
  lost at the depth), ``L(t1) <= D`` and ``L(t2) > -X``, ``X`` the debt (below
  ``RATE_DEBT``; at most ``P - B`` for packets of at most ``P`` bytes, a packet's first
  burst paying from ``L >= B``; 0 with packets of one burst and on the write side): at most
  ``D + X + NUM_CH x r x ceil(T / NUM_CH) <= D + X + r x (T + NUM_CH - 1)`` bytes. A RATE
  change within the window bounds it with each refill's own rate.
- Long-run rate: the same identity with ``cut = 0`` gives ``|paid - r x T| <= D + X +
  NUM_CH x r``. ``cut`` is 0 while the channel is backlogged and granted within ``(D - B) / r``
  cycles of its bucket allowing it (its regulator then is its limit); in a test, the error
  over ``T`` cycles is thus at most ``(D + X + NUM_CH x r) / (r x T)``, 1 % for ``T >= 100 x
  ((D + X) / r + NUM_CH)``. The measurement of the rate tests starts after the initial level
  and the debt are spent (the channel then pays each burst as soon as its rule allows).

A regulated channel never blocks an unregulated one in the arbiters: its output is an
eligibility (request) term like credit or room, so a held channel is skipped, a turn
holder held by its bucket ends its turn (it is no longer ready) and the next channel of the
level goes on. The latency class still wins at the next burst boundary; a regulated
latency-class channel also pays and is held like any other (a packet's later bursts by the
debt rule). The egress stream and the copy lanes carry packets in their packet orders
(:doc:`lbuf`): a packet enters its order at its first burst, which is held until the bucket
holds ``B``; after it, the packet's later bursts are eligible at the full rate (every five
cycles at most, the pay masks) while the debt stays above ``-RATE_DEBT``, so a regulated
packet of up to 17 bursts at the head of the egress order (or a regulated copy descriptor at
the head of a copy order) never makes the consumer wait for the regulator: the consumer
waits for it only as for an unregulated packet (memory latency, the five-cycle spacing of
its grants: 102 bytes per cycle in chiplet-io, above the port; 6.4 in link-bringup, 80 % of
the port). A longer regulated packet still holds its consumer for its bursts beyond the
debt (they go at the regulated rate). On the write side the ingress stream takes one packet
at a time, and S2MM write bursts are still admitted one by one: a regulated S2MM channel
whose packet has filled its WR_CREDITS holds the ingress stream until its bucket lets the
next AW go (not changed by admission by packet).

Fills. A fill descriptor reads nothing, so it is regulated at its copy lane's fill
generator: the generator picks a channel's fill only while ``rate_fill_ok[c]`` (registered)
is high, which is the first-burst rule (the bucket holds ``B``, nothing of ``c`` between its
grant or pick and its pay). The fill is admitted whole and pays its bytes ``P`` (X_LEN x
Y_COUNT x Z_COUNT) at once; it then writes at the full rate, so it never holds its lane for
tokens. While a fill waits for its bucket it is not picked: the generator picks other
channels' fills and the merge passes the lane's copies; only the fill's own channel's later
descriptors wait (they are accepted after the pick, :doc:`wr`). A picked fill waits at
the lane's writer input for at most the copy burst in progress: the merge interleaves the
lane's fills and copies of different channels by write burst. Pipeline: pick in X (the
one-hot ``fill_rate_pick``, a term of the pay masks in that cycle), the generator register
with the fill's channel and size in X+1 (``fill_rate_*``), the fill's pre-pay register in X+2
(``P`` = beats less one x DATA_BYTES + the last beat's bytes, one 48-bit add, saturated at
``2**21 - 1``), pay stage X+3, level in X+4, outputs from it in X+5, as for a burst. A fill's
pay may take the level below ``-RATE_DEBT``: ``E`` saturates at its top, ``(2**21 - 2**-20)``
bytes, in the pay add and in the refill sum (a fill larger than about ``2**21 - D`` bytes is
charged less than its bytes: the regulator is not exact for such fills). No read burst of the
channel is in flight around its fill's pick: the pick needs every plan of the channel's
earlier descriptors popped (their reads returned), and the next descriptor is accepted only
after the pick, granted two cycles later at the earliest while the pick's mask holds the
output low; ``ut_sched_rate_chk`` asserts one pay per channel and cycle. Both fill
generators (bulk and latency copy lane) have their own event path; their pays name different
channels.

Counters: the regulator gives the register bank, registered, the read pay, the write pay
and the two fill pays of each cycle (``valid``, channel, bytes) and a held vector
(``held[c]`` = EN's copy, the channel has a burst or a fill to issue on its regulated side,
the output low); the bank's channel
page counts them into CNT_RATE_BYTES (64 bits, as CNT_BYTES) and CNT_RATE_HELD.

Formal (``dv/formal/ut_sched_rate``): the regulator alone with an environment that keeps
the interface contract and nothing more (the read command's bytes and ``pkt_last`` free;
the harness keeps its own record of the admitted packets from them). The register bank's copies: EN and the depth
threshold load in any cycle in which a free "stopped" input is high, the bucket is held full
in the next cycle and while EN is 0, RATE is free in every cycle (live). The read scheduler
grants a channel that is not S2MM only in a cycle in which its output is high, never twice
in consecutive cycles (the grant register's mask); the sequencer issues the read command one
cycle after the grant with any bytes up to BURST_BYTES, or drops it. The AW arbiter pops a
data slot of a channel only when its output was high, null and drop slots of any channel
at any time, never one channel in consecutive cycles. The direction is a free constant. A
STOPPED channel has no burst between its command (or data pop) and its pay, and a grant
visible while it is STOPPED produces no command: the read and write engines count such a
burst in their busy vectors, which keep the channel from STOPPED (a contract of the design,
not checked by this harness). Properties, per channel: ``a_no_underflow`` (``E < (D + RATE_DEBT) x
2**20`` while the bucket is not held full: the level above ``-RATE_DEBT``), ``a_pay_held``
(``E + b x 2**20 <= D x 2**20`` at the pay of a first burst and of every write burst: such a
burst pays only what the bucket holds), ``a_pay_floor`` (``E + b x 2**20 < (D + RATE_DEBT) x
2**20`` at every pay),
``a_no_overflow`` (the refill sum in its width before the saturation), ``a_pay_fits`` (the
integer pay add without carry), ``a_one_pay``; for a tracked channel (a free constant) and
every window (restarted at a free input, at most 1,024 cycles, broken by a hold full):
``a_window_acct`` (bytes paid x 2**20 + ``E`` at the window's start <= ``E`` now + the
refills, each NUM_CH x the RATE of the cycle before, on the harness's own refill schedule)
and ``a_window_bound`` (bytes paid <= ``D + RATE_DEBT`` + refills), with ``a_window_sizes``
(the sums in their widths). The window properties are only in the bounded task ``lb_win_bmc`` (10 cycles
from reset, link-bringup): a k-induction of them (with the bucket properties proved or
assumed) did not finish within 10 minutes at depths 2 to 8, so they are checked, not
proved; the window bound rests on the proved level bounds and the update rule (the argument
above). PDR (``abc pdr``) on link-bringup had not finished after 13 minutes (frame 43)
and is not a task. Induction invariants (tasks ``lb_kind``, ``cio_kind``, depth 6): a first burst in flight
implies ``E <= THR x 2**20``, a later one ``E < (THR + RATE_DEBT) x 2**20``, a high output one
of the two (the second with the packet admitted); the harness's packet record equals the
design's, only read channels have one, and the registered ``THR + RATE_DEBT`` is right
while the bucket is not held full; bytes in flight at most BURST_BYTES; directions of the
pays; the refill counter and operand. Covers: a held cycle, a refill that saturates at the
depth, a pay of the whole level, two grants of a regulated channel five cycles apart. The
bucket properties are also assertions of ``ut_sched_rate_chk`` (bound in every top-level
test), with the contract checks of the environment (grants and data pops only after a high
output, read command one cycle after its grant, bytes at most BURST_BYTES, one pay per
channel and cycle); the window bound is stated there as the level bound it follows from.

What was run
------------

Admission by packet, regulated fills and the latency-class copy's reserve slot (the
version of ``ut_sched_rate``, ``ut_fill_gen``, ``ut_sched``, ``ut_lbuf_pool``), both
configurations unless stated:

- ``make lint-verilator lint-slang``: clean. Verible format of the changed files: clean.
- ``python3 scripts/formal.py ut_sched_rate`` on admission by packet before the fill
  changes: ``formal: 14 passed, 0 failed`` (lb_kind, cio_kind, lb_win_bmc, lb_cover,
  cio_cover and five deliberate bugs); on that version below. ``ut_sched``: lb_pdr, lb_kind, cio_kind, lb_cover and
  cio_cover pass with the latency-class copy rule; of its deliberate bugs three were found,
  one timed out (1,200 s on an overloaded machine) and the rest were not run. ``ut_lbuf_pool``:
  lb_pdr and lb_cover pass; its other tasks were not run.
- Landing-buffer unit bench (``tb_lbuf``, the rule mirrored in its sequencer and monitor):
  link-bringup seeds 1 to 5 and chiplet-io seeds 1 to 7 pass; link-bringup seed 5 has 356
  latency-class copy bursts, 205 bursts on the latency reserve.
- Top-level, admission by packet alone (before the fill and copy-rule changes),
  link-bringup seed 1: ``rate_block`` passes (the unregulated channel 6.405 bytes per cycle,
  91.5 % of the 7 left; 14.4 % before), ``rate_share``, ``rate_change``, ``rate_regs``,
  ``rate_s2mm``, ``rate_range``, ``rate_lat_class``, ``rate_smoke``, ``rate_smoke_wr``
  pass.
- Top-level on that version (one bench build per configuration, runs started by hand with
  the arguments of ``scripts/run_tests.py``, seed 1 unless stated, checkers bound): pass in
  both configurations: ``rate_block`` (chiplet-io 58.5 bytes per cycle, 97.6 % of the 60
  left; 7.5 % before), ``rate_share``, ``rate_change``, ``rate_regs``, ``rate_s2mm``,
  ``rate_range``, ``rate_lat_class``, ``rate_smoke``, ``rate_smoke_wr``, ``lat_copy_preempt`` (last R beat to AWVALID worst 15 cycles in both,
  descriptor's last R beat to data AR worst 4 in both, now enforced: 8), ``lat_copy_random``
  (seeds 1, 2), ``lat_class_both``, ``perf_lat_class`` (worst 6 and 4), ``perf_fill``
  (chiplet-io 0.959 write beats per cycle), ``perf_fill_egress``, ``perf_egress``,
  ``perf_copy``, ``mixed3_random`` (chiplet-io seed 1, link-bringup seeds 1, 2), the 16
  fill tests of ``tests_fill.list`` and ``tests_filldv.list`` on seed 1; link-bringup
  ``lat_class_lb``. ``rate_fill`` then passed in
  link-bringup (figures logged: 0.155 of 0.5 bytes per cycle) and failed in chiplet-io
  (3.99 of 8 bytes per cycle, the copy 85.7 % of its share): the copy lane's writer input
  took one descriptor at a time, so a picked fill waited behind the other channel's 64 KiB
  copy descriptor. Since the merge interleaves fills and copies by write burst
  (:doc:`wr`, fill generator and merge), ``rate_fill`` passes in both configurations
  (chiplet-io 8.0000 bytes per cycle, error -0.000 %, the copy 108.5 % of what the fills
  leave of 0.9 write beats per cycle; link-bringup logged 0.5003, +0.058 %, the copy
  48.6 %, bound by its 2 write bursts in flight) and so does ``rate_fill_lane`` (copies of
  8 bursts: chiplet-io 8.0010, +0.013 %, the copy 108.6 %; link-bringup 0.5003). ``scripts/run_tests.py`` itself was not run
  on that version (its builds did not finish on the loaded machine).
- ``python3 scripts/formal.py ut_sched_rate`` on that version: ``formal: 16 passed, 0
  failed`` (the five tasks and the six deliberate bugs in their tasks).

Rate regulators (``ut_sched_rate``, ``ut_sched_rate_chk``, the integration in ``ut_sched``,
``ut_wr_issue``, the register bank and ``ut_dma_top``), both configurations:

- ``make lint`` (Verilator ``-Wall``, slang, Verible format, the C driver) and ``make
  elab``: pass.
- ``python3 scripts/formal.py ut_sched_rate``: ``formal: 14 passed, 0 failed`` (lb_kind,
  cio_kind, lb_win_bmc, lb_cover, cio_cover, and five deliberate bugs: the pre-pay mask of
  the read side and the pop mask of the write side taken out, the refill without its
  saturation, the level compare without the fraction, the refill operand without its own
  pay). The first, second and fourth bugs are found as inductions that no longer close (an
  induction invariant fails: ``i_flight_level``, ``i_ok_level``), not as counterexamples of
  the bucket properties within the depth of 6; the saturation bug gives counterexamples of
  ``a_no_underflow`` and ``a_pay_held``; the operand bug a counterexample of
  ``a_window_acct`` in the bounded task.
- ``python3 scripts/formal.py ut_sched``: 44 passed, 0 failed (the harness with
  ``rate_sched_ok`` a free input, in the reference eligibility); ``ut_wr_issue``: 26 passed,
  0 failed (``rate_wr_ok`` tied high in that harness: the write-side gating is not in it).
- The ``perf_`` tests (20 runs, the seeds of the lists), regulators off: every figure of the
  README's measured results unchanged (chiplet-io: ``perf_egress`` 1,024 beats in 1,024
  cycles, ``perf_lat_class`` worst 6 cycles, ``perf_copy`` 0.946 / 0.947 and 0.932 / 0.932,
  ``perf_copy_stall`` 2,165 and 1,650 cycles, ``perf_copy_egress`` 1,228 cycles,
  ``perf_s2mm`` 1,024 beats in 1,024 cycles and 3 cycles; link-bringup ``perf_egress`` 6,820
  cycles, copy 0.162 / 0.162, S2MM 13,647 cycles).
- ``rate_smoke`` (``tests_rate.list``, one regulated and one unregulated MM2S channel, one
  burst per packet): passes in both configurations; chiplet-io set 8 bytes per cycle,
  measured 8.000 (44 bursts of 512 bytes from the fifth AR on in 2,752 cycles), the
  unregulated channel's last AR in cycle 1,947 and the regulated one's in 4,442,
  CNT_RATE_HELD 2,701; link-bringup set 1 byte per cycle, measured 1.000 (32-byte bursts,
  1,376 cycles). It checks the wiring only; the regulator's acceptance tests (several
  regulated channels within 1 %, the window bound, the rate change point) are written
  apart.
- ``rate_smoke_wr`` (one regulated S2MM channel, one packet of 24 bursts, DATA_BYTES / 8
  bytes per cycle, depth two bursts): passes in both configurations; chiplet-io 12,288 bytes
  from the doorbell to the end of the traffic in 1,518 cycles (bounds from the
  specification 1,392 to 3,843), CNT_RATE_HELD 1,345; link-bringup 768 bytes in 819 cycles
  (702 to 2,921).
- Top-level tests of the units changed, regulators off, seed 1, both configurations:
  ``regs_access`` (its unmapped probe of the channel page moved from 0x68 to 0x80, the new
  counters added to its read-only writes), ``regs_strobe``, ``qos_share``, ``s2mm_qos``,
  ``lat_class_lb``, ``cov_lat_wr``, ``mm2mm_lat_class``, ``s2mm_aligned``, ``mm2s_smoke``:
  18 runs, all pass.
- Not run: the other top-level tests of the suite; synthesis with the timing flow. Yosys ``synth`` of ``ut_sched_rate`` alone (chiplet-io, generic cells, no timing):
  711 flops, 10,227 cells; the regulator is glue of ``ut_dma_top``, in no layout unit.

The one-hot copy of the granted channel in the grant register (``seq_grant_t.chan_1h``,
``a_grant_chan_1h`` in ``ut_sched_chk`` and the harness), both configurations, checkers
bound: ``make lint`` and ``make elab`` pass; ``python3 scripts/run_tests.py --jobs 2 --only``
perf_fetch_to_data (2 passed) and perf_lat_class (2 passed), and the tests of perf_egress (2),
perf_copy (6), lbuf_lend (4), mm2s_all_channels (6), mixed3_random (7), drain (20) and
req\_ (20) on the simulators that run built, all passed; lat_class_both: 1 passed and its
listed known failure with the same figures as before (20 to 22 and 84 cycles). ``python3
scripts/formal.py -j 3 ut_sched ut_lbuf_pool``: 56 passed, 0 failed (:doc:`../formal`).
Synthesis of that version: not run.

Bounded lending and the read-engine reserve kept whatever the latency class holds
(``ut_sched``, ``ut_sched_chk``, the ``ut_sched`` harness, the page of that version), both
configurations, with the checkers bound:

- Formal, ``dv/formal/ut_sched``: the harness's abstract landing buffer counts the lent
  copy-pool slots apart and shows ``free_lend``; the reference eligibility uses
  ``free_lend`` for the lent rule and the reserve whatever the latency class holds (the
  held vector is no longer an input). New: ``a_lend_bound``, the invariant
  ``i_lend_apart`` (without it the two k-induction tasks no longer closed on
  ``a_slot_bound``); ``c_lend_last`` now covers the last slot egress may borrow; the cover of
  a bulk burst taking the last entry while the latency class holds one is gone (that state
  is no longer reachable). Results in :doc:`../formal`. The scheduler also runs in the
  ``ut_lbuf_pool`` harness with the product's slot accounting (:doc:`../formal`).
- ``make lint`` and ``make elab``: clean.
- Top-level tests (``scripts/run_tests.py --only``, the seeds of the test lists):
  ``lat_class*`` 8 of 8 (``lat_class_both`` chiplet-io worst 5 cycles over 16 samples, at
  each arrival ``rd_sched_room`` 3 or 4; ``perf_lat_class`` worst 6 cycles in chiplet-io, 4
  in link-bringup), ``perf_egress`` 2 of 2 (chiplet-io 1,024 beats in 1,024 cycles),
  ``perf_copy*`` 6 of 6, the runs named ``*drain*`` 18 of 18, ``req_*`` 20 of 20,
  ``mixed*`` 13 of 13, ``*abort*`` 8 of 8, ``mm2mm*`` 38 of 38 and the two known failures of
  ``mm2mm_err_order_tight``. ``cov_inflight`` fails in chiplet-io (3 seeds; at most 30 read
  bursts in flight where it expects 32: egress may hold 30 landing slots with lending
  bounded) and ``qos_levels`` fails in both configurations (below); both are listed in
  ``dv/known_issues.list``. ``qos_share`` passes (2 of 2), ``mm2s_*`` 62 of 62.
- ``qos_levels``: its windows assume that the landing slots are not yet the limit while the
  channels are in their first packet. With lending bounded, the channels behind the egress
  order's head packet hold fewer slots (link-bringup 12 instead of 14 outside the head
  reserve, chiplet-io 27 instead of 29) and stop within the window: link-bringup levels 3
  and 0 gave 17 and 7 of 24 ARs (12 and 12 expected, within 2), chiplet-io level 3 9 of 18
  (6 expected). Not a grant-order fault: the scheduler's checker (eligibility, order,
  fairness) holds in these runs; the test's window no longer falls before the slot limit.
  On a copy of the design outside the repository with ``LBUF_LEND_SLOTS = LBUF_CP_SLOTS``
  (the whole copy pool lendable again, the lending-bound assertion removed), ``qos_levels``
  passes in both configurations.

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

Landing-slot pools (``ut_sched``, ``ut_sched_chk``, formal harness, the page of
that version). The harness's abstract landing buffer now charges each allocation to a pool as the
interfaces page says (a latency-class burst to the reserve while it has a slot, else to its
consumer's pool; a bulk burst to its consumer's pool), frees any number of slots of each
pool per cycle, takes the direction as part of the free constant configuration and both
head marks as free inputs. Added or changed: the reference eligibility with the pool rules
(``a_elig_exact``, ``a_grant_eligible``), ``a_alloc_slot`` (the pool an allocation is
charged to has a slot), ``a_alloc_lat``, ``a_alloc_bulk`` and ``a_alloc_head_reserve`` on
the consumer's pool and its head mark, ``a_slot_bound`` per pool, ``a_flight_pools`` (the
checker's per-pool accounting), the induction invariants ``i_slots``, ``i_alloc_*`` and
``i_next_*`` per pool, and the covers ``c_copy_head_last`` (the copy order's head takes the
last copy slot), ``c_lat_copy_overflow`` (a latency-class copy burst goes to the copy pool
with the reserve used) and ``c_copy_egress_full`` (a copy burst allocates while the egress
pool is empty, step 25; the ``lb_cover`` depth went from 24 to 40 for it). Run with
``python3 scripts/formal.py ut_sched ut_sched_wr`` (in a separate build folder with
``--build``): the nine tasks of both harnesses pass, and the ten deliberate bugs of the
script's list for these blocks are found in every prove task of their block (29 runs;
``formal: 38 passed, 0 failed``); the new entries
are the latency class taking the last egress slots without the head mark, the egress pool
without its head reserve, the copy pool with the egress head mark and MM2MM channels
counted on the egress pool. On a private copy of the harness without ``a_elig_exact``, in
``lb_pdr``: the last egress slots without the head reserve fail ``a_alloc_head_reserve``,
the other three new bugs fail ``a_grant_eligible``; the reserve kept whatever the latency
class holds is found by no other property, as before. ``ut_sched_chk`` is not part of the
formal harness; the harness (it also builds in the simulator) was run in Verilator with
random inputs and the checker bound (a private bench, not in the project's suite): random
pending, busy and drop bits, head marks that keep the contract (at most one per order, the
egress mark on a bulk MM2S channel, the copy mark on an MM2MM channel, checked by the new
``a_head_marks``), random directions, classes, levels, weights and credits, and phases of
5,000 cycles with free, slow and no releases so that the pools fill. 200,000 cycles, seeds 1
to 3, both configurations (for example chiplet-io seed 1: 67,902 grants, 38,630 of copy
channels): no assertion of the checker or of the harness. With the harness's assertions
made covers, the checker's ``a_elig_exact`` fired on the egress pool without its head
reserve and on MM2MM channels counted on the egress pool. Lint: Verilator ``-Wall`` and
slang of the scheduler files alone, both configurations, with the checkers bound: clean. No
top-level test had run the pool rules at that point (the copy path was not wired at the top
level then); they run in the suite on the committed design (last paragraphs of this
section).

Latency-reserve head rule and lending (``ut_sched``, ``ut_sched_chk``, formal harness, this
version of the page). The harness's abstract landing buffer now charges as the landing
buffer does, with the head marks of each grant's decision cycle (the reserve above
``HEAD_RESERVE`` or with the latency head mark; the egress pool above ``HEAD_RESERVE`` or
with the bulk head mark; else the copy pool, lent while no channel is MM2MM), takes
``lbuf_sched_lat_head`` as a free input and the direction, hence ``lend``, as part of the
free constant configuration. Added or changed: the reference eligibility with both rules
(``a_elig_exact``, ``a_grant_eligible``), ``a_alloc_lat``, ``a_alloc_bulk``,
``a_alloc_head_reserve`` and the invariants ``i_alloc_*``, ``i_next_*`` with the reserve's
head rule and the lent copy pool, ``a_flight_pools`` with the lent pool, and new:
``a_res_head`` (the reserve's last ``HEAD_RESERVE`` slots only to a marked MM2S burst),
``a_eg_head`` (the egress pool's last ones only to the bulk head), ``a_lend_only`` (an
egress burst takes a copy slot only while lent), covers ``c_lat_head_last``,
``c_lat_res_kept`` and ``c_lend`` (reached). ``python3 scripts/formal.py`` with
``--build`` and ``-j 3`` on ``ut_sched``: the five tasks pass; eight of the nine deliberate
bugs of the script's list for ``ut_sched`` are found in every prove task; the ninth (the
latency class taking the last egress slots) quotes a line that changed and is reported by
the script as an error (``formal: 29 passed, 1 failed``) until its entry follows the new
line. That bug on the new line and five new ones (the reserve without its head rule, the
lent pool without its head reserve, the latency mark read for copy channels, lending while
a channel is MM2MM, no lending), each applied to a copy of ``ut_sched`` and run in
lb_pdr, lb_kind and cio_kind the way the script does: all six fail lb_pdr (counterexample on
``a_elig_exact`` or ``a_grant_eligible``) and no longer close in lb_kind and cio_kind. Not
run at that point: ``ut_sched_chk`` in simulation with the new rules, any top-level test
(``cov_inflight``, ``perf_lat_class``; both run on the committed design, below). A change of
direction while the copy pool is lent is not modelled (the configuration is constant in the
harness).

Whole copy pool lent (``ut_sched``, ``ut_sched_chk``, formal harness, the page of
that version). With the copy pool lent under its own head rule, ``cov_inflight`` in chiplet-io saw at
most 31 read bursts in flight instead of 32, and ``qos_levels`` in link-bringup gave the
level-0 channel 9 of 24 reads instead of 12 (within 2): its packet waits behind the level-3
channel's, so its slots are not freed, and it stopped at the egress pool's and the copy pool's
head reserves. The lent rule is now ``free_copy - n > 0`` for every MM2S burst (the reference
eligibility of the checker and of the harness, the harness's ``pool_ok_at`` used by
``a_alloc_*`` and the invariants ``i_alloc_*``, ``i_next_*``; its abstract landing buffer
already charged as the landing buffer does); new cover ``c_lend_last`` (an egress burst
without the head mark takes the last copy-pool slot). The entry of the script's list that
planted this rule as a bug (the lent pool without its head reserve, a bug of the previous
rule) now plants the lent pool without the grants in flight (``free_copy != 0``): lb_pdr fails
``a_alloc_slot``, ``a_alloc_bulk``, ``a_alloc_head_reserve``, ``a_eg_head`` and
``a_flight_pools`` (two lent grants in flight and one copy slot: the third burst falls back to
the egress pool's last slot without the head mark), lb_kind and cio_kind no longer close. The
previous rule put back into a copy of ``ut_sched`` fails lb_pdr on the new harness
(counterexample; ``a_lat_first`` in the trace found).
``python3 scripts/formal.py --build <folder> -j 3 ut_sched``: the five tasks pass (lb_cover
reaches ``c_lend_last``) and each of the 13 deliberate bugs of the script's list for
``ut_sched`` is found in lb_pdr, lb_kind and cio_kind (``formal: 44 passed, 0 failed``).
Top-level tests, both configurations, the seeds of the test lists, with the checkers, on a
copy of the design with the copy path wired, before it was committed: ``cov_inflight`` (6
runs, 32 read bursts in flight in every chiplet-io round), ``qos_levels`` (2; link-bringup
levels 3 and 0: 14 and 10 of 24), ``perf_lat_class`` (2), ``lat_class_lb`` (2),
``lat_class_both`` (2), ``perf_copy*`` (6), ``mixed_random`` (6) and the 18 runs of the tests
named ``*drain*`` pass; of the 8 runs named ``*abort*``, ``mm2mm_abort`` in link-bringup
failed there (an ingress beat waited 20,000 cycles for TREADY) with this rule and with the
previous one alike; on the committed design it passes (below). Lint of the scheduler files
alone (Verilator ``-Wall``, slang), both configurations: clean. Not run: the random Verilator
bench of the harness with the new rule.

On the committed design with the copy path integrated (the version of both schedulers then),
both configurations:

- Formal: ``python3 scripts/formal.py ut_sched`` gives ``formal: 44 passed, 0 failed`` (the
  five tasks and the 13 deliberate bugs in lb_pdr, lb_kind and cio_kind) and
  ``python3 scripts/formal.py ut_sched_wr`` gives ``formal: 8 passed, 0 failed`` (the four
  tasks and the two deliberate bugs in both prove tasks). The whole ``make formal`` was not
  run again (:doc:`../formal` records an earlier run).
- ``make lint`` (Verilator ``-Wall`` and slang on the whole design with the checkers, Verible
  format, the C driver) and ``make elab`` (Yosys ``read_slang`` of the whole design): pass.
- The project's suite (``make test``, ``ut_sched_chk`` and ``ut_sched_wr_chk`` bound in every
  top-level test): 361 runs passed, 0 failed, and the two known failures of
  ``dv/known_issues.list``, ``mm2mm_err_order_tight`` in both configurations (read codes are
  carried per read burst and packed beat, not per byte, so a read error is reported ahead of
  a write error on earlier bytes of the same read burst). Among the passing runs:
  ``cov_inflight`` (6), ``qos_levels`` (2), ``qos_share`` (2), ``mm2mm_abort`` (2), every
  ``*drain*`` run, ``perf_egress`` (chiplet-io 1,024 beats in 1,024 cycles; link-bringup
  logged, 6,820 cycles), ``perf_lat_class`` (chiplet-io worst 6 cycles from the last
  descriptor beat to the data AR), ``lat_class_lb``, ``perf_copy`` and ``perf_copy_stall``
  (figures in :doc:`../testplan`, PERF-02), ``perf_copy_egress`` (logged: 1,024 egress beats
  in 1,228 cycles beside copies on 3 channels) and ``lat_class_both``.
- ``lat_class_both`` (chiplet-io), the latency class with MM2S, S2MM and MM2MM channels
  saturating both directions: worst 5 cycles from the last descriptor beat to the data AR,
  with 10 of its 16 samples counted as saturated. At each arrival each pool's head-reserve
  slot and 3 to 4 read-engine entries were still free: bulk bursts never take a pool's last
  slot, and 30 bulk landing slots cannot fill 31 bulk read-engine entries, so the test logs
  the entries held and does not require them all taken. On the write side the
  latency-class AW was granted at the next AW boundary after its slot completed: the fifth
  handshake after AWREADY rose, the four before it granted before its slot was complete.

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
arbiter advanced during a turn, lb_pdr fails ``a_fair_grants``. At the top level the arbiter
runs inside the write engine, with ``ut_sched_wr_chk`` bound, in every S2MM and MM2MM test of
the suite (above).
