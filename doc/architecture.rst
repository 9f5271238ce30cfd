Architecture
============

Utica-DMA is a descriptor-ring DMA engine for a chiplet of a multi-die package. It moves
data between the chiplet's memory (an AXI4 data port and an AXI4 descriptor port) and the
die-to-die link adapter, which the chip presents as an egress and an ingress AXI4-Stream
port. Software sets up rings, rings doorbells and controls channels over an APB4 port on its
own clock. This document is the specification of the block; the unit sections in
``doc/units/`` refine it. Which parts are built in this release is listed in the README's
known issues.

Block diagram
-------------

::

   APB --> [regs: APB front end | handshake crossing | register bank] <--> [ctl]
                                 | ring setup, doorbells, QoS, control
                                 v
   desc port AR/R <--> [fetch] --descriptors--> [seq: read agen | write agen] <-- [sched]
                                                   | read bursts            ^ write plans
                                                   v                        |
   data port AR ------ [rd] --slots--> [lbuf: banked SRAM, slot table]     |
   data port R  ------>       -------->   | egress order    | copy order    |
                                          v                 v               |
                                   [pack: egress]    [pack: copy]           |
                                          |                 | packed stream |
                                          v                 v               |
   egress AXIS <-------------------- [egress]       [wr: aligners, write buffer,
   ingress AXIS -------------------> [ingress] ---> AW/W issue, B tracking] --> data AW/W/B
   desc port AW/W/B <--> [cpl: transfer/response queues, batching, coalescing, MSI] --> irq

Units
-----

==========  ===========================================================================
Unit        Function
==========  ===========================================================================
regs        APB4 slave, pulse-and-acknowledge crossing, core-domain register bank, QoS
            shadows, level interrupt
ctl         channel controller: run, halt, drain, abort, error-halt, stopped
fetch       descriptor fetcher: ring walkers, prefetch store, ownership and range checks,
            hold until last-of-chain, partial-chain timeout, poll timer
sched       channel scheduler: latency class, four priority levels, weighted round-robin,
            read credits, landing-slot reservation
seq         transfer sequencer: descriptor acceptance, read-side and write-side two-stage
            3-D address generators
rd          read engine: AR issue, outstanding bursts, R path
lbuf        landing buffer: banked one-port SRAM, slot allocator, per-channel in-order slot
            lists, per-burst ready and first error, egress packet order
pack        realigner and packer: pipelined byte rotator, joins rows, bursts and gather
            descriptors, closing beat after a halt
egress      egress stream port, outputs from flops
wr          write engine: ingress and copy aligners, write buffer, AW/W issue, B tracking
ingress     ingress stream port: routing by TDEST, drop mode
cpl         completion writer, batching, interrupt coalescing, MSI, interrupt events
common      FIFOs, register slices, arbiters, synchronizers, RAM and clock-gate wrappers,
            byte rotator
top         ``ut_dma_top``: instances and wiring only
==========  ===========================================================================

The interfaces between the units are specified in :doc:`interfaces`; the memory formats,
error codes and channel states in :doc:`formats`; the register map in :doc:`registers`.

Data flows
----------

Each channel has a direction, loaded while the channel is stopped (CTRL.DIR): MM2S moves
memory to the egress stream, S2MM the ingress stream to memory, MM2MM memory to memory. One
descriptor moves one 3-D block.

MM2S. The fetcher reads descriptors of the channel's ring into its prefetch store and
releases an egress chain (SOP to EOP) to the sequencer only when the chain's EOP descriptor
is in the store. The sequencer accepts one descriptor per channel context, writing the
completion transfer entry at acceptance, and the scheduler grants one channel per cycle; the
read-side address generator turns the granted channel's context into one read burst per
grant. The read engine allocates a landing slot for each burst at issue and issues the AR;
R beats land in the slot. The egress packer reads the slots of the packet at the head of the
egress packet order (a slot once it is ready, or its beats as they are written: those of a
latency-class slot, and those of a bulk slot while the packer streams; :doc:`interfaces`,
copy path, cut-through), rotates and joins their bytes into lane-0 packed beats, and the
egress port sends them. When the sink accepts the beat that holds a descriptor's last byte,
the egress port reports it to the completion writer, which writes the record.

MM2MM. As MM2S up to the landing buffer; then one of two copy lanes of the same structure:
bulk copy channels go through the bulk copy order, the copy packer and the bulk copy aligner,
latency-class copy channels (``QOS.LAT_CLASS`` = 1) through the latency copy order, a second
copy packer and a second copy aligner with write-buffer slots of their own. Each copy
aligner turns its packed stream into destination-aligned write bursts planned by the
write-side address generator. The lanes share the copy consumer's bank phase of the landing
buffer (the latency lane reads first, and reads a latency-class slot's beats as they land),
the AW and W issue (latency-class AWs first) and the B tracking (:doc:`interfaces`, copy
path).

S2MM. The ingress port routes beats by TDEST to the ingress aligner of the write engine; a
packet that ends before its descriptor's buffer is full completes the descriptor with the
bytes received and EOP = 1; a buffer that fills first completes with EOP = 0.

Ordering and flow control
-------------------------

- Descriptors of a channel are accepted, transferred and completed in ring order.
  Completion records leave in descriptor order per channel.
- ARID and AWID of the data port carry the channel, so each channel's bursts return in
  order while channels interleave.
- No read burst is issued unless its landing slot is allocated, so RREADY of the data port
  is high whenever out of reset, however long the sink stalls. Prefetch entries are
  reserved when a descriptor fetch is issued, so RREADY of the descriptor port never drops
  either.
- No write burst starts until all its data is in the write buffer, so WVALID never drops
  inside a burst.
- No burst crosses a 4 KB boundary or exceeds the configured maximum burst length.
- The egress port sends one packet at a time; gather descriptors of a packet leave with no
  gaps: TKEEP is all ones except on the last beat, and TLAST is only there. A packet left
  open on the stream by a drain of its channel is closed with one null beat (TKEEP zero,
  TLAST, the TID of that channel) before any other packet starts; a complete packet never
  ends that way (:doc:`units/stream`, drain, halt, abort).
- Every unit exports a per-channel busy vector that covers its pipeline and its outgoing
  handoff registers; STOPPED is reported only when all are clear.

Landing-slot reservation and deadlock freedom
---------------------------------------------

The landing buffer has SLOTS slots of one burst each. Consumers read in order: the egress
packer follows the egress packet order (a FIFO of packets in the order their first bursts
were allocated, with a separate FIFO for latency-class packets), the copy packer follows the
copy descriptor order. A slot can only be freed by its consumer, in that order. A burst may
take one of the last HEAD_RESERVE free bulk slots only if it belongs to the packet at the
head of its consumer's order; latency-class bursts may also take the LAT_SLOTS reserved
latency slots.

Why no deadlock: suppose every slot is held and no consumer can progress. The egress
consumer can progress whenever the head packet's next slot is ready, and a slot becomes
ready as soon as its read data has landed, which needs nothing but the memory. So the head
packet must be waiting for a burst not yet issued. While fewer than HEAD_RESERVE bulk slots
are free only head-packet bursts may allocate, and bursts of other packets cannot take the
last free slot; the head packet therefore always finds a slot after the slots it already
holds are consumed, and it cannot be blocked by other packets' slots. Latency-class packets
have their own slots and order.

The slots are counted in three pools (:doc:`interfaces`, copy path): the latency reserve,
the copy pool of ``LBUF_CP_SLOTS`` and the egress pool of the rest. A bulk burst takes a
slot of its consumer's pool only; a latency-class burst takes the reserve, or else its
consumer's pool under that pool's head-reserve rule. A pool therefore holds only slots that
its own consumer frees, and the argument above holds for each consumer order and its pool
alone: a stalled egress sink stalls the egress consumer only, and the copy consumer keeps
its whole pool however long the sink stalls.

The copy pool serves two consumers, the bulk and the latency copy lane, each with its own
copy order. One copy head mark covers both orders: only the marked packet takes the copy
pool's last HEAD_RESERVE slots, its holder keeps it until its last burst, and a free mark
goes to the other order's eligible head first. So the packet each copy lane is in gets the
mark after at most one descriptor of the other lane has finished issuing, and neither lane
waits for the other without bound (:doc:`units/lbuf`, landing-slot pools). The two lanes
share the copy bank phase (the latency lane first), which delays the bulk lane's reads only
while the latency lane reads a slot it is consuming.

Clocks, resets and the crossing
-------------------------------

Two clocks: ``clk`` (core, 500 MHz) and ``pclk`` (APB, 100 MHz), each with an active-low
asynchronous reset that the top level synchronizes (asynchronous assert, synchronous
deassert) in ``ut_reset_sync``. Everything except the APB front end runs on ``clk``. The APB
front end captures one access at a time and carries it to the core domain through the
pulse-and-acknowledge handshake synchronizer ``ut_cdc_handshake``, holding address, write
data and strobes stable until the acknowledge returns with read data and PSLVERR; PREADY is
low until then. This is the only clock crossing. A doorbell is a register write and crosses
the same way; its latency budget starts at the core-domain write strobe.

Latency budgets
---------------

Targets of the requirements, in core cycles, chiplet-io:

=======================================================  ======  ===========================
Path                                                     Budget  Pipeline
=======================================================  ======  ===========================
doorbell core-domain write strobe to descriptor AR       4       walker update, fetch
handshake                                                        arbitration, AR register
last descriptor R beat to first data AR handshake        4       fetcher register with
                                                                 bypass, grant register,
                                                                 stage 1, stage 2 into the
                                                                 AR register
latency-class descriptor, last beat to first data AR,    8       wins the next grant, takes
15 other channels saturating both directions                     a reserved slot and the
                                                                 reserved fetch
last egress beat accepted, or last B, to completion      3       response register, record
AWVALID, batching off                                            select, AW/W registers
=======================================================  ======  ===========================

Throughput analysis
-------------------

Egress, 64 KiB at 100-cycle read latency, one beat per cycle. A landing slot lives for about
the read latency plus one burst plus the consume time: about 100 + 8 + 8 plus a few pipeline
cycles, about 130 cycles. At one beat per cycle a burst of 8 beats is consumed every 8
cycles, so one channel needs about 130 / 8 = 17 slots in flight; the read credit (reset
value: all slots) and the 30 bulk slots of chiplet-io allow it, and the 32 read bursts in
flight cover it. The scheduler grants a channel at most once every three cycles (grant,
stage 1, stage 2), and one burst every 8 cycles is needed. The packer and the egress port
sustain one beat per cycle with a registered TREADY. The measure: cycles from the first to
the last egress beat exceed the number of beats by at most 2.

Unaligned memory-to-memory copy at 40-cycle latency, 0.9 read and 0.9 write beats per cycle:
about 40 + 16 cycles of slot lifetime need 7 slots per direction; write bursts are issued
only when complete, so the write buffer holds one burst being filled and the bursts in
flight; 16 write bursts in flight cover 40 cycles of write-response latency at one burst per
8 cycles.

RAMs and timing
---------------

==========================  =====================  =======================================
Store                       chiplet-io             Wrapper
==========================  =====================  =======================================
landing buffer              256 x 512, 4 banks     ``ut_ram_1p`` (pairs of fakeram7_64x256)
write buffer                128 x 512              ``ut_ram_1r1w``
descriptor prefetch         64 descriptors         ``ut_ram_1r1w``
completion queues           16 x 8 entries         ``ut_ram_1r1w``
==========================  =====================  =======================================

Everything else is flops; link-bringup fits in flops. RAM reads are synchronous, one cycle.
At 500 MHz: one 48-bit add per stage; the 512-bit rotator in two stages; no search of a RAM,
no divide or modulo on signals.
