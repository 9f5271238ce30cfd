# Utica-DMA

A 16-channel descriptor-ring DMA engine in SystemVerilog for a chiplet of a multi-die
package. It moves data between the chiplet's memory (AXI4 data port, 512 bits; AXI4
descriptor port, 128 bits) and the die-to-die link adapter (AXI4-Stream egress and
ingress, 512 bits). Software controls it over an APB4 port on its own clock. The
specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

This release builds the memory-to-egress (MM2S) path end to end. The write side (write
engine, ingress port, S2MM and MM2MM) is not built yet: see the known issues.

## Block diagram

```
 APB4 (pclk) --> [regs: APB front end | handshake crossing | register bank] <--> [ctl]
                                       | ring setup, doorbells, QoS, control
                                       v
 desc AR/R <--> [fetch: ring walkers, prefetch] --descriptors--> [seq: 3-D read agen]
                                                                   ^        | bursts
                                                          [sched] -+        v
 data AR <----------------------------------------------------- [rd: 32 bursts in flight]
 data R  --> [lbuf: banked SRAM, slots, per-burst ready] <-- slot per burst, R beats
                  | egress packet order
                  v
             [pack: byte rotator, gather join, halt close] --> [egress] --> egress AXIS
 desc AW/W/B <-- [cpl: transfer/response queues, batching, coalescing, MSI] --> irq
 (not built: write engine, ingress port, copy packer; data AW/W tied off, ingress TREADY 0)
```

## Features in this release (tested at the top level by `make test`)

- 16 channels (2 in link-bringup), each a descriptor ring in memory with a 64-byte
  descriptor (`doc/formats.rst`) and a 16-byte completion record per descriptor.
- APB4 register port on `pclk`, one pulse-and-acknowledge crossing to the core clock,
  PSLVERR on unmapped addresses; the register map of `doc/registers.rst`.
- Descriptor fetcher: doorbell as a cumulative producer index, fetches of 1 to 4
  descriptors that never cross the ring end or 4 KB, up to 8 fetches in flight,
  phase-bit ownership check (a descriptor not yet owned is fetched again on the next
  doorbell or poll), hold until the chain's EOP descriptor is fetched, poll timer and
  partial-chain timeout, range and zero-length checks.
- Scheduler: one grant per cycle, 4 priority levels with weighted round-robin, per-channel
  read credits, a latency class with reserved landing slots.
- Sequencer: two-stage 3-D read address generator (x length, y and z counts with signed
  strides), unaligned heads and tails, 4 KB and burst-length splits, keyhole (FIXED)
  source.
- Read engine and landing buffer: 32 read bursts in flight, a landing slot allocated at
  issue (RREADY high out of reset, however long the sink stalls), ARID = channel, banked
  one-port SRAM, per-burst ready, first-failing-beat error capture.
- Packer and egress port: pipelined 64-lane byte rotator, gather descriptors of one packet
  joined without gaps, TKEEP all ones but on the last beat, TLAST only there, outputs from
  flops, one packet at a time.
- Completion writer: records in descriptor order per channel, written only after the sink
  accepted the descriptor's last beat; batching up to 8 records under a timeout; interrupt
  coalescing by count and timer; MSI write and level interrupt.
- Channel control: run, halt (closes an open packet on its last byte), drain, abort (drain
  and ring reset of one channel), error-halt with the failing descriptor logged, recovery
  without a core reset. A packet left open on egress by a drain is closed with one null
  beat (TKEEP zero, TLAST).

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
  `dv/tests/tests.list` (both configurations, fixed seeds, random initial state,
  assertions on), run by `scripts/run_tests.py`. Runs listed in `dv/known_issues.list` are
  reported as known failures.
- `make elab`: Yosys `read_slang` of the whole design in both configurations: no latch,
  no combinational loop, no undriven or multiply driven net.

Tools: Verilator 5, slang, Verible, Yosys with `read_slang`, Python 3, the asap7 Liberty
files of the OpenROAD flow scripts (`FLOW_HOME`, default `/opt/orfs/flow`) for the macro
black boxes in `make elab`.

## Measured results (chiplet-io, `make test`)

| Target (requirements)                                 | Measured                | Test          |
|-------------------------------------------------------|-------------------------|---------------|
| 64 KiB egress, 100-cycle read latency: 1 beat / cycle | 1,024 beats, 1,025 cyc. | perf_egress   |
| doorbell strobe to descriptor AR: at most 4 cycles    | 3 cycles                | perf_doorbell |
| last desc. R beat to first data AR: at most 4      | 4 cycles             | perf_fetch_to_data |
| last egress beat to record AWVALID, no batching: <= 3 | 3 cycles                | perf_cpl      |
| latency class: last desc. R beat to data AR, reads saturated: <= 8 | 4 cycles | perf_lat_class |

Each performance test fails when its target is missed (chiplet-io); in link-bringup it
logs the figure only.

Other measurements (not part of CI, each run by its make target):

| Figure (make target)                    | chiplet-io     | link-bringup   | Target     |
|-----------------------------------------|----------------|----------------|------------|
| setup WNS, slow corner, 500 MHz (synth) | +85.3 ps       | +322.1 ps      | >= 0 ps    |
| cells, macros (synth)                   | 369,587, 16    | 104,023, 0     |            |
| RTL lines (coverage)                    | 99.6 %         | 99.7 %         | 90 %       |
| RTL branches (coverage)                 | 90.4 %         | 97.3 %         | 90 %       |
| covergroup bins hit (coverage)          | 388 of 388     | 228 of 228     | all        |
| proofs and bug runs (formal)            | 69 passed, 0 failed, both configurations | | all |

Details: `doc/synthesis.rst`, `doc/coverage.rst`, `doc/formal.rst`. Synthesis timing has
ideal clocks and no wires. Layout (`make pnr UNIT=<module>`, link-bringup, unit by unit):
7 of 12 units routed with 0 DRC violations and no negative setup or hold slack at either
corner (worst setup slack +47 ps in ut_pack); see the layout section of
`doc/synthesis.rst`.

## Known issues

- Not built: the write engine, the ingress port, S2MM and MM2MM transfers, the copy packer.
  The top level ties the data port's AW and W channels low, holds BREADY high and ingress
  TREADY low. Channels with another direction than MM2S are not accepted by the sequencer.
- Not measured, as the write side is not built: unaligned copy throughput (0.9 read and
  0.9 write beats per cycle); the latency-class figure is measured with the reads
  saturated only (perf_lat_class), not both directions.
- The descriptor port must not interleave the R beats of different bursts (the fetcher
  assembles one fetch at a time per the port's order).
- The two resets (`rst_n`, `presetn`) must be asserted together: the register crossing
  (`ut_cdc_handshake`) is reset in both domains.
- A latency-class packet of more bursts than the reserved latency slots may wait behind
  bulk traffic when the bulk slots are scarce.
- In link-bringup (4 reads in flight) no read-engine entry is reserved for the latency
  class: its first data read can wait for a bulk burst to return (perf_lat_class logs up
  to 44 cycles there; the 8-cycle target is chiplet-io's, where it measures 4).
- The read engine issues a command of a draining channel that was already queued; its data
  is discarded by the landing buffer.
- Per-group register pages for virtual functions are reserved in the map, not built.
- Coverage meets its target with a small margin in chiplet-io branches (90.4 %); the arms
  not taken are listed in `doc/coverage.rst` (write responses and ingress drops, which need
  the write side; batching and counters on most channels).
- Layout is incomplete: link-bringup (104,023 cells) is laid out unit by unit; 7 of 12
  units are clean, ut_lbuf did not finish routing, ut_regs, ut_cpl and the fetcher's store
  and assembly blocks were not run. The per-unit port delays (30 % of the period on each
  side) do not budget the paths between units, so the assembled design is not timed after
  layout. There is no gate-level test of the netlist and no start from X in Icarus.
- Not part of CI yet: `make coverage`, `make formal`, `make mutants`, `make synth`.
- No test fails (`dv/known_issues.list` does not exist). Cases the tests do not reach yet
  (for example completion and MSI write errors, halt corner cases at 1, B-1 and B held
  bytes, QOS shadowing while running, PSTRB on most registers) are listed one a line at the
  end of `doc/testplan.rst`.
- Mutants (`doc/mutants.rst`): of 30 drawn faults, 29 are killed (5 of them by the test
  added for them), 1 is equivalent, proved with SymbiYosys rather than eqy or mcy; the
  proof harness is not in the repository.
