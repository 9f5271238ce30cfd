# Utica-DMA

A 16-channel descriptor-ring DMA engine in SystemVerilog for a chiplet of a multi-die
package. It moves data between the chiplet's memory (AXI4 data port, 512 bits; AXI4
descriptor port, 128 bits) and the die-to-die link adapter (AXI4-Stream egress and
ingress, 512 bits). Software controls it over an APB4 port on its own clock. The
specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

This release builds all three directions end to end: memory to egress stream (MM2S),
ingress stream to memory (S2MM) and memory to memory (MM2MM, through the landing buffer's
copy order, a second packer and a second write aligner). What is not met or not built is
listed in the known issues.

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
  read credits, a latency class with reserved landing slots and one reserved read-engine
  entry in every configuration; the same arbitration core issues the write side's AW, where
  one write-burst entry is kept for the latency class.
- Sequencer: two-stage 3-D read and write address generators (x length, y and z counts
  with signed strides), unaligned heads and tails, 4 KB and burst-length splits (read and
  write burst limits), keyhole (FIXED) source and destination.
- Read engine and landing buffer: 32 read bursts in flight, a landing slot allocated at
  issue (RREADY high out of reset, however long the sink stalls), ARID = channel, banked
  one-port SRAM read by two consumers (egress and copy) in fixed bank phases, per-burst
  ready, first-failing-beat error capture; slots counted in three pools (latency reserve,
  copy pool, egress pool; the copy pool is lent to egress while no channel is MM2MM), each
  with a head reserve for its consumer's head packet; a drain cancels the channel's
  commands not yet on the bus (no AR, slot freed at once).
- Packer and egress port: pipelined 64-lane byte rotator, gather descriptors of one packet
  joined without gaps, TKEEP all ones but on the last beat, TLAST only there, outputs from
  flops, one packet at a time.
- Ingress port and write engine (S2MM): TREADY from a flop, TDEST routing, packets
  discarded (GERR.IN_ROUTE) when TDEST names no channel or a channel that is not S2MM,
  drop mode for packets that find no descriptor (CNT_DROPS), TKEEP format errors
  (STREAM_FORMAT); a pipelined write aligner into write-buffer slots of one burst; a burst
  issued only when its slot is complete, AW and W from flops, W without gaps, WSTRB for
  partial and keyhole words, AWID = channel, 16 bursts between AW and B; a packet that
  ends early completes its descriptor with the bytes received and EOP = 1, a buffer that
  fills first with EOP = 0; the first failing write response decides the code.
- Memory-to-memory copy (MM2MM): each copy descriptor is its own transfer; 3-D source and
  destination of the same shape with their own strides, keyhole on either side, any lane
  offsets; the copy packer joins the source rows into a packed stream that the copy aligner
  writes into destination-aligned bursts of the write buffer's copy share; the next copy
  descriptor's reads start while the previous one's writes are pending; data of a failing
  read is written and the record's code is the first failing event (read or write).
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
make lint test elab
```

- `make lint`: Verilator `-Wall` and slang on both configurations with the checkers,
  Verible format check of every SystemVerilog file. Waivers are in `lint/` with reasons.
- `make test`: the unit benches of `dv/unit/unit.list` and the top-level tests of
  `dv/tests/tests.list` and `tests_*.list` (read side, write side, copy, copy performance;
  both configurations, fixed
  seeds, random initial state, assertions on), run by `scripts/run_tests.py`. Runs listed
  in `dv/known_issues.list` are reported as known failures.
- `make elab`: Yosys `read_slang` of the whole design in both configurations: no latch,
  no combinational loop, no undriven or multiply driven net.

Tools: Verilator 5, slang, Verible, Yosys with `read_slang`, Python 3, the asap7 Liberty
files of the OpenROAD flow scripts (`FLOW_HOME`, default `/opt/orfs/flow`) for the macro
black boxes in `make elab`.

## Measured results (chiplet-io, `make test`)

| Target (requirements)                                 | Measured                | Test          |
|-------------------------------------------------------|-------------------------|---------------|
| 64 KiB egress, 100-cycle read latency: 1 beat / cycle | 1,024 beats, 1,024 cyc. | perf_egress   |
| doorbell strobe to descriptor AR: at most 4 cycles    | 3 cycles                | perf_doorbell |
| last desc. R beat to first data AR: at most 4      | 4 cycles             | perf_fetch_to_data |
| last egress beat to record AWVALID, no batching: <= 3 | 3 cycles                | perf_cpl      |
| latency class: last desc. R beat to data AR, reads saturated: <= 8 | worst 6 cycles | perf_lat_class |
| latency class, both directions saturated (MM2S, S2MM, MM2MM on 15 channels): <= 8 | worst 5 cycles (10 saturated samples of 16) | lat_class_both |
| unaligned copy, 40-cycle read and write latency: >= 0.9 read and 0.9 write beats / cycle (first AR to last B) | 0.946 / 0.947 (lane 5 to 43), 0.932 / 0.932 (lane 61 to 2) | perf_copy |
| the same, egress sink stalled, egress pool held | 0.946 / 0.946, 0.931 / 0.931 | perf_copy_stall |
| S2MM 64 KiB, 100-cycle write latency, aligned and unaligned destination: first to last ingress beat <= beats + 2 | 1,024 beats, 1,024 cycles | perf_s2mm |
| last write response to record AWVALID, no batching: <= 3 | 3 cycles | perf_s2mm |

Each performance test fails when its target is missed (chiplet-io); in link-bringup it
logs the figure only. Logged, not enforced: 64 KiB egress at 100-cycle latency beside
copies on three channels, 1,024 beats in 1,228 cycles (perf_copy_egress); sixteen copy
descriptors back to back, 0.936 / 0.937 (perf_copy); link-bringup copy 0.162 / 0.162 beats
per cycle (2 write bursts in flight, a 4-slot copy pool). `lat_class_lb` also enforces the
latency-class figure (8 cycles) in link-bringup, where it measures 4 cycles.

Other measurements (not part of CI, each run by its make target):

| Figure (make target)                    | chiplet-io     | link-bringup   | Target     |
|-----------------------------------------|----------------|----------------|------------|
| setup WNS, slow corner, 500 MHz (synth) | +102.8 ps      | +345.0 ps      | >= 0 ps    |
| cells, macros (synth)                   | 655,955, 33    | 154,715, 0     |            |
| paths under 300 ps before placement (synth) | 48, listed with reasons | none | pipelined or listed |
| RTL lines (coverage, before the write side) | 99.6 %     | 99.7 %         | 90 %       |
| RTL branches (coverage, before the write side) | 90.4 % | 97.3 %         | 90 %       |
| covergroup bins hit (coverage, before the write side) | 388 of 388 | 228 of 228 | all |
| proofs and bug runs (formal)            | 116 passed, 0 failed (42 proofs and covers, 74 bug runs), both configurations | | all |

Details: `doc/synthesis.rst`, `doc/coverage.rst`, `doc/formal.rst`. Synthesis timing has
ideal clocks and no wires. Layout (`make pnr UNIT=<module>`, link-bringup, unit by unit, run
before the write side): 7 of 12 units routed with 0 DRC violations and no negative setup or
hold slack at either corner; see the layout section of `doc/synthesis.rst`.

## Known issues

- The read code of a copy is carried per read burst and per packed beat, not per byte: a
  read error response is reported ahead of a write error on earlier bytes of the same read
  burst (`mm2mm_err_order_tight` fails in both configurations and is listed in
  `dv/known_issues.list`; the specification asks for the first failing byte in transfer
  order).
- `lat_class_both` cannot show every bulk landing slot and read-engine entry taken when the
  latency-class descriptor arrives: bulk bursts never take a pool's last (head-reserve)
  slot, and the 30 bulk landing slots cannot fill the 31 bulk read-engine entries; the log
  shows 1 or 2 egress-pool slots, 1 copy-pool slot and 3 or 4 read entries free at arrival.
- The latency class on the write side: a latency-class AW can wait behind up to 4 bulk AWs
  already queued in the AW queue (no reserve there), and the write buffer keeps no slot for
  the latency class (a latency-class S2MM packet waits behind earlier ingress packets).
- While no channel is MM2MM the copy landing-slot pool is lent to egress; a channel that
  becomes MM2MM then waits for the lent slots to be consumed, which a stalled egress sink
  delays. While lending, the egress order's room does not cap the lent grants (repeated
  drains behind a stalled egress head could overfill the egress order; not tested).
- The landing buffer's two consumers read in fixed bank phases: a packet start or a read
  gap waits up to 3 cycles for its bank (the egress figures above include it).
- The deadlock freedom of the three landing-slot pools with the latency-reserve head rule is
  argued in `doc/units/lbuf.rst` and the scheduler side is proved on an abstract buffer
  (`make formal FORMAL_ARGS=ut_sched`); the landing buffer's charge rule is not proved.
- Most directed copy tests (`mm2mm_*` but `mm2mm_3d`) run the memory model at its default
  latency without stalls, so further seeds change little; the random tests (`mixed3_random`,
  `mixed_random`) and `mm2mm_3d` vary with the seed. A probe of 2,653 runs on further
  seeds found no design fault; it found `req_abort_lat_cp` sampling its starting condition
  once (24 of 200 seeds failed there), which the test now waits for, bounded (seeds 1 to
  120 pass in both configurations); the condition is checked when the abort's register
  write is issued, about 36 cycles before it takes effect.
- link-bringup S2MM and copy are bound by its 2 write bursts in flight: perf_s2mm logs
  1,024 beats in 13,643 cycles, perf_copy 0.162 beats per cycle (the targets are
  chiplet-io's).
- A channel whose QOS.WR_CREDITS is 0 stalls the ingress writer, and so the ingress
  stream for every channel, at its first beat (the writer handles one packet at a time).
- A drain of an S2MM channel whose packet is open on the ingress stream ends only when the
  link sends that packet's TLAST (the port accepts and discards the channel's beats to it).
- The read-engine entry reserved for the latency class is kept only while some channel is
  in the latency class and no latency-class burst holds an entry: a channel that starts in
  the latency class while bulk bursts hold every entry waits once for one to return.
- A latency-class packet of more bursts than the reserved latency slots may wait behind
  bulk traffic when the bulk slots are scarce.
- The landing buffer caps its reported free slots by the room of the packet orders (dead
  entries of drained channels hold no slot); the bound is argued in `doc/units/lbuf.rst`,
  not proved, and no test fills an order with dead entries.
- Per-group register pages for virtual functions are reserved in the map, not built.
- Not part of CI yet: `make coverage`, `make formal`, `make mutants`, `make synth`. The
  coverage, mutant and layout figures above are from before the write side; `make
  coverage`, `make mutants` and the layout were not run again (their pages say so);
  `make formal` and `make synth` were run on this release.
- Layout is incomplete: link-bringup is laid out unit by unit (`make pnr`); before the
  write side, 7 of 12 units were clean, ut_lbuf did not finish routing, ut_regs, ut_cpl and
  the fetcher's store and assembly blocks were not run; the write-side units were not run.
  The per-unit port delays do not budget the paths between units, so the assembled design
  is not timed after layout. There is no gate-level test of the netlist and no start from
  X in Icarus.
- Apart from `mm2mm_err_order_tight` (above), no test fails. Cases the tests do not reach yet, or
  reach only in part (for example QOS and DIR writes while a channel has traffic, a write
  credit of 0, MAX_WR_LOG2 = 0, the producer-count wrap), are listed one a line at the end
  of `doc/testplan.rst`.
- Mutants (`doc/mutants.rst`): of 30 drawn faults, 29 are killed (5 of them by the test
  added for them), 1 is equivalent, proved with SymbiYosys rather than eqy or mcy; the
  proof harness is not in the repository. The table predates the write side.
