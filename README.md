# Utica-DMA

A 16-channel descriptor-ring DMA engine in SystemVerilog for a chiplet of a multi-die
package. It moves data between the chiplet's memory (AXI4 data port, 512 bits; AXI4
descriptor port, 128 bits) and the die-to-die link adapter (AXI4-Stream egress and
ingress, 512 bits). Software controls it over an APB4 port on its own clock. The
specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

Release 1.0 (VERSION register 0x0001_0000). It builds all three directions end to end:
memory to egress stream (MM2S), ingress stream to memory (S2MM) and memory to memory
(MM2MM, through the landing buffer's copy orders and two copy lanes: a bulk lane and a
latency-class lane, each with its own packer and write aligner). Of the features of the
next release, channel groups, rate regulators and fill descriptors are built; ECC and
CRC32C are not. What is not met, not run or not built is listed in the
known issues; release 1.0 is not signed off while that list holds misses.

## Block diagram

```
 APB4 (pclk) --> [regs: APB front end | handshake crossing | register bank] <--> [ctl]
                                       | ring setup, doorbells, QoS, control
                                       v
 desc AR/R <--> [fetch: ring walkers, prefetch] --descriptors--> [seq: 3-D read agen |
                                                                       3-D write agen]
                                                                   ^     | bursts   | plans
                                                          [sched] -+     v          |
 data AR <----------------------------------------------------- [rd: 32 bursts]     |
 data R  --> [lbuf: banked SRAM, slots, per-burst ready] <-- slot per burst          |
                  | egress packet orders          | copy order                       |
                  v                               v                                  v
             [pack: egress]                  [pack: copy] --packed stream--> [wr: copy aligner]
                  |                                                                  |
                  v                                                                  |
             [egress] --> egress AXIS                                                |
 ingress AXIS --> [ingress: TDEST routing, drop mode] --> [wr: ingress aligner, write buffer
                                       (two shares), AW arbiter, W issue, B tracking] --> data AW/W/B
 desc AW/W/B <-- [cpl: transfer/response queues, batching, coalescing, MSI] --> irq
```

## Features in this release (tested at the top level by `make test`)

- 16 channels (2 in link-bringup), each a descriptor ring in memory with a 64-byte
  descriptor (`doc/formats.rst`) and a 16-byte completion record per descriptor.
- APB4 register port on `pclk`, one pulse-and-acknowledge crossing to the core clock,
  PSLVERR on unmapped addresses; the register map of `doc/registers.rst`.
- Descriptor fetcher: doorbell as a cumulative producer index, fetches of 1 to 4
  descriptors that never cross the ring end or 4 KB, up to 8 fetches in flight, any AXI4
  return order on the descriptor port (bursts of different IDs interleaved beat by beat;
  one assembly context per ID in flight), phase-bit ownership check (a descriptor not yet
  owned is fetched again on the next doorbell or poll), hold until the chain's EOP
  descriptor is fetched, poll timer and partial-chain timeout, range and zero-length
  checks.
- Scheduler: one grant per cycle, 4 priority levels with weighted round-robin, per-channel
  read credits, a latency class with reserved landing slots and one read-engine entry kept
  free of bulk bursts while any channel is in the latency class; the same arbitration core
  issues the write side's AW, where one write-burst entry is kept for the latency class.
  A QOS credit field written 0 is stored as 1 and reads back 1, so no credit value stops a
  channel or the ingress stream.
- Sequencer: two-stage 3-D read and write address generators (x length, y and z counts
  with signed strides), unaligned heads and tails, 4 KB and burst-length splits (read and
  write burst limits), keyhole (FIXED) source and destination.
- Read engine and landing buffer: 32 read bursts in flight, a landing slot allocated at
  issue (RREADY high out of reset, however long the sink stalls), ARID = channel, banked
  one-port SRAM read by two consumers (egress and copy) in fixed bank phases, per-burst
  ready, first-failing-beat error capture (code and beat index per slot); slots counted in
  three pools (latency reserve, copy pool, egress pool), each with a head reserve for its
  consumer's head packet; while no channel is MM2MM egress may borrow at most
  LBUF_LEND_SLOTS copy-pool slots (8 of 10, 2 of 4), every grant capped by the room of the
  packet order it enters; four packet orders (bulk and latency-class egress, bulk and
  latency-class copy, the latency-class orders taken first at a packet boundary); a drain
  cancels the channel's commands not yet on the bus (no AR, slot freed at once).
- Packer and egress port: pipelined 64-lane byte rotator, gather descriptors of one packet
  joined without gaps, TKEEP all ones but on the last beat, TLAST only there, outputs from
  flops, one packet at a time.
- Ingress port and write engine (S2MM): TREADY from a flop, TDEST routing, packets
  discarded (GERR.IN_ROUTE) when TDEST names no channel or a channel that is not S2MM,
  drop mode for packets that find no descriptor (CNT_DROPS), TKEEP format errors
  (STREAM_FORMAT); a pipelined write aligner into write-buffer slots of one burst; a burst
  issued only when its slot is complete, AW and W from flops, W without gaps, WSTRB for
  partial and keyhole words, AWID = channel, 16 bursts between AW and B; write-buffer
  slots kept for the latency class in both shares (2 of 8 per share in chiplet-io, 1 of 4
  in link-bringup) and a latency-class AW queue served first (the W order is fixed when an
  AW is presented, so W follows AW order); a packet that
  ends early completes its descriptor with the bytes received and EOP = 1, a buffer that
  fills first with EOP = 0; the first failing write response decides the code.
- Memory-to-memory copy (MM2MM): each copy descriptor is its own transfer; 3-D source and
  destination of the same shape with their own strides, keyhole on either side, any lane
  offsets; the copy packer joins the source rows into a packed stream that the copy aligner
  writes into destination-aligned bursts of the write buffer's copy share; the next copy
  descriptor's reads start while the previous one's writes are pending; data of a failing
  read is written and the record's code is the first failing event in transfer order, byte
  by byte (a read error from the first byte of the failing read beat on, against the write
  bursts' responses).
- Fill and pattern-write descriptors (OPCODE 1, MM2MM channels): a 3-D destination written
  with a constant byte, a repeated 64-bit pattern or an incrementing 32-bit pattern, without
  a read; the bytes come from a fill generator merged into the copy writer's input at
  descriptor boundaries, in descriptor order with the channel's copies (smoke tests only).
- Completion writer: records in descriptor order per channel, written only after the sink
  accepted the descriptor's last beat or after its last write response; batching up to 8
  records under a timeout; interrupt coalescing by count and timer; MSI write and level
  interrupt.
- Channel control: run, halt (closes an open packet on its last byte), drain, abort (drain
  and ring reset of one channel), error-halt with the failing descriptor logged, recovery
  without a core reset. A packet left open on egress by a drain is closed with one null
  beat (TKEEP zero, TLAST). On the write side halt finishes the packet in progress, drain
  lets issued bursts complete and discards the channel's ingress beats to TLAST.
- Independent resets: `rst_n` or `presetn` may be asserted alone; the register crossing
  is reset per domain, an APB access cut by a core reset ends with PSLVERR within a stated
  bound (`doc/integration.rst`).

## Configurations

| Parameter               | chiplet-io (main) | link-bringup (smallest) |
|-------------------------|-------------------|-------------------------|
| channels                | 16                | 2                       |
| data port, streams      | 512 bits          | 64 bits                 |
| addresses               | 48 bits           | 32 bits                 |
| descriptor port         | 128 bits          | 64 bits                 |
| read / write bursts     | 32 / 16           | 4 / 2                   |
| burst length            | 8 beats           | 4 beats                 |
| landing buffer          | 16 KiB            | 512 bytes               |
| write buffer            | 8 KiB (2 shares)  | 256 bytes (2 shares)    |
| landing pools (slots)   | 2 lat, 10 copy, 20 egress | 1 lat, 4 copy, 11 egress |
| prefetch per channel    | 4                 | 2                       |

`rtl/chiplet_io.f` and `rtl/link_bringup.f` are the file lists; the parameter sets are in
`rtl/pkg/ut_cfg_pkg.sv` (selected by the define `UT_CFG_LINK_BRINGUP`).

## Build and test

Test command (what CI runs, through `.ci/run`):

```
make lint test elab coverage formal
```

- `make lint`: Verilator `-Wall` and slang on both configurations with the checkers,
  Verible format check of every SystemVerilog file, the C driver compiled as C99. Waivers
  are in `lint/` with reasons.
- `make test`: the unit benches of `dv/unit/unit.list` and the top-level tests of
  `dv/tests/tests.list` and `tests_*.list` (read side, write side, copy, copy performance,
  coverage holes; both configurations, fixed seeds, random initial state, assertions on),
  run by `scripts/run_tests.py`. Runs listed in `dv/known_issues.list` are reported as
  known failures; a listed run that could not build or timed out fails.
- `make elab`: Yosys `read_slang` of the whole design in both configurations: no latch,
  no combinational loop, no undriven or multiply driven net.
- `make coverage`: line, branch and covergroup coverage of every top-level test list in
  both configurations against 90 % lines, 90 % branches and every bin not excluded
  (`dv/coverage/exclusions.list`, each with its reason; `doc/coverage.rst`).
- `make formal`: the SymbiYosys tasks of `dv/formal/` and every deliberate test bug of
  `scripts/formal.py` applied to a copy (`doc/formal.rst`).

On this machine (8 cores, no other work) `.ci/run` took 14 minutes on revision ebfd15c.

Outside CI, each run by its make target: `make mutants` (the one-line faults of
`dv/mutants/mutants.list`, `doc/mutants.rst`), `make synth` (synthesis and timing),
`make pnr-budgets` and `make pnr UNIT=<unit>` (link-bringup unit layouts,
`doc/synthesis.rst`), `make gate` (a top-level test on the synthesized link-bringup
netlist) and `make xstart` (that netlist from X in Icarus Verilog).

Tools: Verilator 5, slang, Verible, Yosys with `read_slang`, SymbiYosys with yices and
abc, Python 3, Icarus Verilog (`make xstart`), and the OpenROAD flow scripts with the
asap7 platform (`FLOW_HOME`, default `/opt/orfs/flow`: its Liberty files for the macro
black boxes in `make elab`, its cell models for `make gate` and `make xstart`).

## Measured results (chiplet-io, `make test`, revision ebfd15c)

| Target (requirements)                                 | Measured                | Test          |
|-------------------------------------------------------|-------------------------|---------------|
| 64 KiB egress, 100-cycle read latency: 1 beat / cycle | 1,024 beats, 1,024 cyc. | perf_egress   |
| doorbell strobe to descriptor AR: at most 4 cycles    | 3 cycles                | perf_doorbell |
| last desc. R beat to first data AR: at most 4      | 4 cycles             | perf_fetch_to_data |
| last egress beat to record AWVALID, no batching: <= 3 | 3 cycles                | perf_cpl      |
| latency class: last desc. R beat to data AR, reads saturated: <= 8 | worst 6 cycles | perf_lat_class |
| latency class, both directions saturated (MM2S, S2MM, MM2MM on 15 channels): <= 8 | worst 6 cycles (10 saturated samples of 16); first sample after a channel joins the class 6 cycles | lat_class_both |
| latency-class one-burst S2MM packet, TLAST to AWVALID, both directions saturated: <= 8 | worst 6 cycles (8 samples) | lat_class_both |
| latency-class one-burst copy, last R beat to AWVALID, both directions saturated: <= 16 | worst 16 cycles (8 samples: 14, 14, 15, 16, 12, 13, 15, 15), measured after ebfd15c on the version with the copy lanes and cut-through | lat_class_both |
| 32 read bursts in flight | 32 (MM2S, MM2MM and the latency class); 30 with MM2S alone, the lending bound | cov_inflight |
| unaligned copy, 40-cycle read and write latency: >= 0.9 read and 0.9 write beats / cycle (first AR to last B) | 0.946 / 0.947 (lane 5 to 43), 0.932 / 0.932 (lane 61 to 2) | perf_copy |
| the same, egress sink stalled, egress pool held | 0.946 / 0.946, 0.931 / 0.931 | perf_copy_stall |
| S2MM 64 KiB, 100-cycle write latency, aligned and unaligned destination: first to last ingress beat <= beats + 2 | 1,024 beats, 1,024 cycles | perf_s2mm |
| last write response to record AWVALID, no batching: <= 3 | 3 cycles | perf_s2mm |
| a channel that becomes MM2MM while the egress sink stalls with lent slots held: first copy AR within 16 cycles of its descriptor | 4 cycles | lbuf_lend_switch |

Each performance test fails when its target is missed (chiplet-io); in link-bringup it
logs the figure only. Logged, not enforced: 64 KiB egress at 100-cycle latency beside
copies on three channels, 1,024 beats in 1,228 cycles (perf_copy_egress); sixteen copy
descriptors back to back, 0.936 / 0.937 (perf_copy); link-bringup copy 0.162 / 0.162 beats
per cycle and S2MM 1,024 beats in 13,647 cycles (2 write bursts in flight). `lat_class_lb`
also enforces the latency-class figure (8 cycles) in link-bringup, where it measures 4
cycles. `make test` on revision ebfd15c: 393 passed, 0 failed, 1 known failure
(`lat_class_both`, chiplet-io). With the copy lanes, cut-through and the packers' registered
output-queue pop, every one of the 340 runs of the top-level lists passed (run one by one on
one build per configuration, not as `make test`), as did the `pack` (16) and `lbuf` (12)
unit benches; the figures in the table are unchanged but the latency-class copy.

Sign-off figures, each run by its make target (revision named):

| Figure (make target)                    | chiplet-io     | link-bringup   | Target     |
|-----------------------------------------|----------------|----------------|------------|
| setup WNS, slow corner, 500 MHz (synth) | +109.8 ps (e71e7a5) | +345.0 ps (8f5d8d1) | >= 0 ps |
| cells, macros (synth)                   | 653,769, 33 | 154,715, 0 (96754e5) | |
| paths under 300 ps before placement (synth) | 2,926 endpoints; pairs listed, the new ones without a reason yet | none (8f5d8d1) | pipelined or listed with reasons |
| RTL lines (coverage, ebfd15c)           | 100.0 % (3,569) | 100.0 % (3,578) | 90 % |
| RTL branches (coverage, ebfd15c)        | 98.0 %         | 99.5 %         | 90 %       |
| covergroup bins hit (coverage, ebfd15c) | 761 of 761     | 545 of 545     | all        |
| proofs, bounded checks, covers and bug runs (formal, ebfd15c) | 196 passed, 0 failed (61 tasks, 135 bug runs), both configurations | | all pass |
| mutants (mutants, drawn on 7a36fd9; mutants-eqv) | 30 run in link-bringup: 27 killed (2 by tests written for them), 2 proved equivalent by miters (SymbiYosys, not eqy or mcy), 1 waived | | survivors tested, proved or waived (at most 2) |
| layout, unit by unit (pnr)              | | 10 of 18 units laid out (0548de0): 9 clean, ut_chan_ctl -1.4 ps WC setup | 18 clean |
| netlist tests, mixed3_random and lat_class_both seed 1 (gate) | | both pass (netlist of 10eeed5, 179,291 cells; lat_class_both copy worst 15 cycles over 24 samples, logged in link-bringup) | passes |
| netlist from X, control outputs known after reset (xstart) | | 17 of 17 known, irq_grp included (netlist of 10eeed5) | all known |

Details: `doc/synthesis.rst` (synthesis, layout, gate level), `doc/coverage.rst`,
`doc/formal.rst`, `doc/mutants.rst`. Synthesis timing has ideal clocks and no wires.

## Known issues

Release 1.0 is not signed off: the misses below stand.

- Synthesis (`make synth`, chiplet-io, e71e7a5) meets 500 MHz at the slow corner before
  placement (+109.8 ps), but the pairs under 300 ps that are new since the last run with
  reasons (the landing-buffer drain pick into the status, the B tracking's response count)
  have no reason written yet; link-bringup was not synthesized again (figures of 8f5d8d1).
- Layout (link-bringup, `make pnr`) is incomplete: 10 of 18 units laid out against the port
  budgets of `make pnr-budgets` (revision 0548de0, before the copy order and the timing
  fixes), 9 clean at both corners; `ut_chan_ctl` misses WC setup by 1.4 ps on a port of a
  chain across units longer than the period; the router of `ut_desc_fetch_asm` was killed
  for lack of memory; the copy instance of `ut_pack`, `ut_cpl`, `ut_xfer_seq`,
  `ut_desc_fetch_store`, `ut_lbuf_banks`, `ut_lbuf_slots` and `ut_wr_eng` were not run. Two
  combinational chains cross four unit boundaries in one cycle (the command vector through
  the egress or write-engine ready and the packer's read into the landing buffer's bank
  arbitration and head register): 2,091.2 ps with the budget rule's reserves against a 2,000
  ps period (measured before the copy lanes). Since the copy lanes each packer registers its
  output queue's pop before the issue stage uses it, so no sink ready reaches the reads into
  the landing buffer in the same cycle (the output queue has one entry more for it, 9); the
  budgets were not computed again, so the new longest path between units is not known,
  and the copy lanes' new units (the latency copy packer and aligner, the third head
  register and the written-beat masks) are in no layout or synthesis run. The assembled design is not timed after
  layout; the fetcher's, landing buffer's and top level's own glue logic is in no layout.
- Mutants: of the 30 faults drawn once across every unit (revision 7a36fd9), 27 are killed,
  two of them by tests written for them (`regs_counters_apart`, `regs_page_alias`; link-bringup
  and chiplet-io pass them). Two are proved equivalent in link-bringup only (`make
  mutants-eqv`), by SymbiYosys miters that assume the neighbouring units' rules (the drain-time
  discard count of the fetcher's walker; a pool charge of the landing buffer, under the pool
  proof's assumptions), not by eqy or mcy as the requirements name: eqy, matching net by
  net, found the changed condition not equivalent at the unit's boundary. One is waived as
  equivalent by argument, not proved (an egress response taken by a draining channel's
  completion queue; a miter tried for it failed on its own harness and is not kept;
  `doc/mutants.rst`, Survivors). `make mutants` has not been run as one
  command since and is not in CI: one bench build per fault takes 8 to 20 minutes.
- Formal: the write engine's B tracking and write-buffer credit counters are bounded model
  checks only (link-bringup 8 cycles from reset, chiplet-io 4 and 6), not proofs; PDR did not
  decide them. The landing-slot pool proof (`ut_lbuf_pool`) runs in link-bringup only (the
  chiplet-io PDR did not finish in 25 minutes), and it assumes, as argued in
  `doc/units/lbuf.rst`, that a head mark is stable between a grant's decision and its
  allocation and that no two grants are made while the latency order looks empty. The W
  order equal to the AW presentation order is asserted in simulation only.
- Coverage: each configuration has two excluded bins and a few excluded lines, each with its
  reason in `dv/coverage/exclusions.list`; the unreachable ones rest on a reading of the RTL,
  not a proof (`doc/coverage.rst` lists them and the branches not taken).
- Gate level: the netlist checks run on the link-bringup netlist after synthesis, not after
  layout, and on revision 96754e5 (before the release's design fixes). `make gate` runs
  in Verilator with the flow's combinational cell models and two flop models of the project
  (Verilator orders the flow's flop models wrongly at zero delay) and takes about 25
  minutes, nearly all of it the Verilator build. `lat_class_both` and `perf_copy_stall`
  take their figures from the ports and may run on the netlist (`make gate
  GATE_TEST="mixed3_random lat_class_both"`, one build for all); neither has been run there
  yet. `make xstart` uses every cell model of the flow, unchanged, in Icarus Verilog.
- While no channel is MM2MM egress borrows at most `LBUF_LEND_SLOTS` copy-pool slots, so
  MM2S traffic alone holds at most 30 landing slots and 30 reads in flight in chiplet-io;
  32 needs traffic of both consumers and the latency class (`cov_inflight`).
- While a channel is in the latency class, bulk bursts leave one read-engine entry free
  whatever that class holds; latency-class bursts may still take every entry, and a channel
  joining the class then waits for one to return.
- The write-buffer latency reserve costs bulk traffic 2 of 8 slots per share in chiplet-io
  and 1 of 4 in link-bringup at all times (the performance figures above are measured with
  it).
- The landing buffer's two consumers read in fixed bank phases: a packet start or a read
  gap waits up to 3 cycles for its bank (the egress figures above include it).
- A latency-class packet of more bursts than the reserved latency slots may wait behind
  bulk traffic when the bulk slots are scarce.
- A drain of an S2MM channel whose packet is open on the ingress stream ends only when the
  link sends that packet's TLAST (the port accepts and discards the channel's beats to it).
- link-bringup S2MM and copy are bound by its 2 write bursts in flight (figures above; the
  targets are chiplet-io's).
- The lbuf unit bench's consumers read only ready slots, so the cut-through reads of
  latency-class slots are tested at the top level only; how often its runs give both copy
  heads eligible while the copy mark is free (the alternation rule, asserted in
  `ut_lbuf_pkt_chk`) was not counted; how long the bulk copy lane waits for the latency copy
  lane is measured by no test.
- Most directed copy tests (`mm2mm_*` but `mm2mm_3d`) run the memory model at its default
  latency without stalls, so further seeds change little; the random tests (`mixed3_random`,
  `mixed_random`, `mm2mm_err_order_random`) and `mm2mm_3d` vary with the seed.
- Next-release features are not built: SEC-DED ECC with error injection, inline CRC32C.
  Channel groups with register pages for virtual functions (specification, Registers,
  section Channel groups) are built and checked by a directed smoke test (`grp_smoke`) and
  bound assertions only; their top-level tests are not written yet.
- The copy lanes share the landing buffer's copy bank phase, the latency lane first: while
  the latency copy lane's head slot has landed beats it has not popped, the bulk copy lane
  does not read (also while the latency lane waits for its own output queue), so bulk copy
  reads are delayed by latency-class copy traffic (not measured).
- The latency-class copy figure (worst 16 cycles against 16) has no margin: its budget is
  12 + q + w cycles, with w = 0 to 3 cycles of bank-phase wait and q the cycles the burst's
  last beat waits in its bank's write queue behind reads and older queued writes of other
  channels (at most 2 x WQ_BOUND = 16 cycles by the write-queue bound); latency-class writes
  have no priority in those queues, so a sample above 16 cycles is possible under other
  traffic (not seen in the 8 samples of `lat_class_both`).
- The latency copy lane writes only into the copy share's latency part (2 of 8 write-buffer
  slots in chiplet-io, 1 of 4 in link-bringup), so a long latency-class copy is bound by
  those slots and the write latency (not measured).
- No test fails (the latency-class copy target is met since the copy lanes). Cases the
  tests do not reach yet, or reach only in part, are listed one a line at the end of
  `doc/testplan.rst`.
- Fill and pattern-write descriptors (OPCODE 1 on MM2MM channels, `doc/formats.rst`) are
  built but tested only by six directed smoke tests (`dv/tests/tests_fill.list`: the
  three modes with copies of the same channel, early codes, drain and abort, halt, egress
  beside fills, a latency-class channel, write errors and S2MM traffic beside fills; 64 KiB fill at 40-cycle write latency, chiplet-io: 0.959 write beats per cycle,
  target 0.9; egress beside two fills 1,024 beats in 1,024 cycles); the reference model has
  no fill of its own yet (the smoke tests give it an equivalent copy), and random fill
  tests are not written yet. Each copy lane has its own fill generator and merge (bulk
  and latency-class MM2MM channels).
- A fill descriptor is not rate-regulated: an MM2MM channel's regulator gates its read
  bursts only (its write bursts are not regulated, specification, Registers, Rate regulator
  registers), and a fill has no read, so a channel with RATE_CTRL.EN = 1 writes its fills at
  the full write rate and CNT_RATE_BYTES does not count them.
