# Utica-DMA

A 16-channel descriptor-ring DMA engine in SystemVerilog for a chiplet of a multi-die
package. It moves data between the chiplet's memory (AXI4 data port, 512 bits; AXI4
descriptor port, 128 bits) and the die-to-die link adapter (AXI4-Stream egress and
ingress, 512 bits). Software controls it over an APB4 port on its own clock. The
specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

Version 2.0 (VERSION register 0x0002_0000): release 1.0 (all three directions end to end:
memory to egress stream (MM2S), ingress stream to memory (S2MM), memory to memory (MM2MM))
with a latency-class copy lane and cut-through reads of latency-class landing slots, and
the five features of the next release: token-bucket rate regulators, channel groups with
register pages for virtual functions, fill and pattern-write descriptors, SEC-DED ECC with
error injection on the memories and queues, and the inline CRC32C per descriptor. The
VERSION value was not raised for the last two (the ECC registers and the CRC fields are
additions a driver of 2.0 does not use). What is not met, not run or not built is in the
known issues; the version is not signed off while that list holds misses.

## Block diagram

```
 APB4 (pclk) --> [regs: APB front end | handshake crossing | register bank, group pages]
                                       | ring setup, doorbells, QoS, rates   <--> [ctl]
                                       v
 desc AR/R <--> [fetch: ring walkers, prefetch] --descriptors--> [seq: 3-D read agen |
                                                                       3-D write agen]
                                            [rate: token buckets] --> [sched] --+ | bursts
                                                                                | v  | plans
 data AR <----------------------------------------------------- [rd: 32 bursts]      |
 data R  --> [lbuf: banked SRAM, slots, per-burst ready, cut-through reads]             |
        | egress packet orders      | bulk copy order        | latency copy order     |
        v                           v                        v                        v
   [pack: egress]            [pack: bulk copy]        [pack: latency copy]   [fill generators]
        |                           | + fill merge           | + fill merge           |
        v                           v                        v                        |
   [egress] --> egress AXIS  [wr: bulk copy aligner]  [wr: latency copy aligner] <----+
 ingress AXIS --> [ingress: TDEST routing, drop mode] --> [wr: ingress aligner, write buffer
                         (ingress, bulk copy, latency copy parts), AW arbiter, W issue,
                          B tracking] --> data AW/W/B
 desc AW/W/B <-- [cpl: transfer/response queues, batching, coalescing, MSI] --> irq, irq_grp
```

## Features (tested at the top level by `make test`)

- 16 channels (2 in link-bringup), each a descriptor ring in memory with a 64-byte
  descriptor (`doc/formats.rst`) and a 16-byte completion record per descriptor.
- APB4 register port on `pclk`, one pulse-and-acknowledge crossing to the core clock,
  PSLVERR on unmapped addresses; the register map of `doc/registers.rst`.
- Descriptor fetcher: doorbell as a cumulative producer index, fetches of 1 to 4
  descriptors that never cross the ring end or 4 KB, up to 8 fetches in flight, any AXI4
  return order on the descriptor port, phase-bit ownership check, hold until the chain's
  EOP descriptor is fetched, poll timer and partial-chain timeout, range and zero-length
  checks; after a descriptor read error the failing descriptor is fetched again without a
  new doorbell: at CTRL.RUN = 1 after the error-halt, or, with CONT_ON_ERR, about 4,096
  cycles after the error or at the next doorbell (`doc/units/fetch.rst`).
- Scheduler: one grant per cycle, 4 priority levels with weighted round-robin, per-channel
  read credits, a latency class with reserved landing slots and one read-engine entry kept
  free of bulk bursts while any channel is in the latency class; the same arbitration core
  issues the write side's AW, where one write-burst entry is kept for the latency class.
- Token-bucket rate regulators, one per channel (RATE_CTRL, RATE, RATE_DEPTH): a rate in
  bytes per cycle with 20 fraction bits, a depth in bytes; a read packet (MM2S SOP to EOP,
  one MM2MM descriptor) is admitted at its first burst while the bucket holds the largest
  burst, and its later bursts go at the full rate into a debt of less than 16 bursts
  (RATE_DEBT), each burst paying its bytes; S2MM write bursts one by one; a fill descriptor
  at its fill generator's pick, paying its bytes there; one refill per cycle (NUM_CH x the
  rate); counters of bytes granted and cycles held; the latency class still wins the next
  grant and pays (`doc/units/sched.rst`, `doc/registers.rst`).
- Sequencer: two-stage 3-D read and write address generators (signed strides), unaligned
  heads and tails, 4 KB and burst-length splits, keyhole (FIXED) source and destination.
- Read engine and landing buffer: 32 read bursts in flight, a landing slot allocated at
  issue (RREADY high out of reset, however long the sink stalls), ARID = channel, banked
  one-port SRAM read by three consumers (egress, bulk copy lane, latency copy lane; the two
  copy lanes share the copy bank phase, the latency lane first in every cycle), per-burst
  ready for bulk copy slots, cut-through reads of latency-class slots as their beats are
  written and of bulk egress slots within the egress packer's read stream, so no doorbell
  phase costs a bank rotation, first-failing-beat error capture; slots counted in three pools with head
  reserves; four packet orders (bulk and latency-class egress, bulk and latency-class copy).
- Packers and egress port: pipelined 64-lane byte rotator, gather descriptors of one packet
  joined without gaps, TKEEP all ones but on the last beat, TLAST only there, outputs from
  flops; each packer registers its output queue's pop, so no sink ready reaches the landing
  buffer's reads in the same cycle.
- Ingress port and write engine (S2MM): TDEST routing, drop mode, TKEEP format errors; a
  pipelined write aligner per writer (ingress, bulk copy, latency copy), a burst issued
  only when its slot is complete, AW and W from flops, W without gaps, WSTRB for partial
  and keyhole words, 16 bursts between AW and B, a latency-class AW queue served first; a
  packet that ends early completes its descriptor with EOP = 1, a buffer that fills first
  with EOP = 0.
- Memory-to-memory copy (MM2MM) on two lanes: bulk channels on the bulk copy lane,
  latency-class channels on the latency copy lane (its own packer, aligner, write-buffer
  slots and RAM), so a latency-class copy never waits for a bulk copy at the landing-buffer
  read, the packer, the aligner or the write buffer, and at the AW arbiter for at most the
  AW in the AW register; record code in transfer order, byte by byte.
- Fill and pattern-write descriptors (OPCODE 1 on MM2MM channels): a 3-D destination
  written with a constant byte, a repeated 64-bit pattern or an incrementing 32-bit pattern,
  without a read; a fill generator and merge in front of each copy lane's writer, in
  descriptor order with the channel's copies (`doc/formats.rst`, `doc/units/seq.rst`).
- Channel groups (8, 2 in link-bringup): the physical function assigns channels to groups
  (GRP_MAP0/1, changed only while the channel is stopped) and enables groups; each group
  has a 4 KiB page with its channels numbered from 0 (every channel-page register), a cause
  register, an error log and its own level line `irq_grp[g]` (`doc/registers.rst`).
- Completion writer: records in descriptor order per channel, written only after the sink
  accepted the descriptor's last beat or after its last write response; batching up to 8
  records under a timeout; interrupt coalescing by count and timer; MSI write and level
  interrupt.
- SEC-DED ECC (Hsiao code, 8 check bits per 64 data bits, stored beside the data in the
  same RAM word or flops): the landing-buffer banks, both write-buffer shares, the
  descriptor prefetch store, the completion transfer and response queues, the read
  engine's AR queue, the write engine's queues and B-tracking table, the ingress and egress
  data registers; decoded in the existing read cycles (no latency figure moves); a
  single-bit error corrected and counted, a double-bit error detected and the data
  poisoned: its descriptor completes with ECC_UNCORR and the channel error-halts; a
  poisoned control entry halts its channel, or sets GERR.ECC_FATAL where the channel is
  not known; per memory a corrected and an uncorrected counter, the last error address and
  an injection control (one or two bits, next write or every write) (`doc/registers.rst`,
  section "SEC-DED ECC"; `doc/units/common.rst`).
- Inline CRC32C per descriptor (CRC_EN, CRC_CMP, CRC_EXPECT; `doc/formats.rst`): computed at
  64 bytes per cycle by one engine at the egress packer's output, one at each copy packer's
  output and one at the ingress aligner's input, with partial beats and several descriptor
  ends in one beat; the CRC32C in the record (CRC_VALID, bits 95:64), CRC_MISMATCH under
  every other code (`doc/units/crc.rst`).
- Channel control: run, halt (closes an open packet on its last byte), drain, abort (drain
  and ring reset of one channel; a packet left open on the egress stream is closed by one
  null beat with the packet's TID, also when the command lands on its first beat), error-halt with the failing descriptor logged, recovery
  without a core reset.
- Independent resets: `rst_n` or `presetn` may be asserted alone (`doc/integration.rst`).

## Configurations

| Parameter               | chiplet-io (main) | link-bringup (smallest) |
|-------------------------|-------------------|-------------------------|
| channels, groups        | 16, 8             | 2, 2                    |
| data port, streams      | 512 bits          | 64 bits                 |
| addresses               | 48 bits           | 32 bits                 |
| descriptor port         | 128 bits          | 64 bits                 |
| read / write bursts     | 32 / 16           | 4 / 2                   |
| burst length            | 8 beats           | 4 beats                 |
| landing buffer          | 16 KiB            | 512 bytes               |
| landing pools (slots)   | 2 lat, 10 copy, 20 egress | 1 lat, 4 copy, 11 egress |
| write buffer (slots)    | 8 KiB: 8 ingress, 6 bulk copy, 2 latency copy | 256 bytes: 4, 3, 1 |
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
  coverage holes, latency copy lane, rate regulators, channel groups, fill descriptors,
  mutant survivors, release fixes; both configurations, fixed seeds, random initial state, assertions on),
  run by `scripts/run_tests.py`. Runs listed in `dv/known_issues.list` are reported as
  known failures; a listed run that could not build or timed out fails.
- `make elab`: Yosys `read_slang` of the whole design in both configurations: no latch,
  no combinational loop, no undriven or multiply driven net.
- `make coverage`: line, branch and covergroup coverage of every top-level test list in
  both configurations against 90 % lines, 90 % branches and every bin not excluded
  (`dv/coverage/exclusions.list`, each with its reason; `doc/coverage.rst`).
- `make formal`: the SymbiYosys tasks of `dv/formal/` and every deliberate test bug of
  `scripts/formal.py` applied to a copy (`doc/formal.rst`).

`.ci/run` on a fresh clone of revision 0fd8341 with an empty HOME passed in 108 minutes
on this machine (8 cores, beside a synthesis and three layouts): lint; test (631 passed, 0
failed, no known failure); elab; coverage (chiplet-io lines 99.9 %, branches 96.9 %, bins
870 of 870; link-bringup 99.9 %, 98.7 %, 650 of 650: target met); formal (238 passed, 0
failed, 1,165 s of formal wall time). Later commits change documents, the desc_rd_err_resume
test's retry window (that test passes in both configurations on bd3bdd4, run alone) and the
netlist build of `make gate`; on 4b0f48f the same command passed in 25
minutes on a quiet machine (569 passed).

Outside CI, each run by its make target: `make mutants` (the one-line faults of
`dv/mutants/mutants.list`, `doc/mutants.rst`), `make mutants-eqv` (the equivalence proofs
of two of them), `make synth` (synthesis and timing),
`make pnr-budgets` and `make pnr UNIT=<unit>` (link-bringup unit layouts,
`doc/synthesis.rst`), `make gate` (top-level tests, `GATE_TEST`, on the synthesized
link-bringup netlist) and `make xstart` (that netlist from X in Icarus Verilog).

Tools: Verilator 5, slang, Verible, Yosys with `read_slang`, SymbiYosys with yices and
abc, Python 3, Icarus Verilog (`make xstart`), and the OpenROAD flow scripts with the
asap7 platform (`FLOW_HOME`, default `/opt/orfs/flow`: its Liberty files for the macro
black boxes in `make elab`, its cell models for `make gate` and `make xstart`).

## Measured results (chiplet-io, `make test`, revision 544ab7e)

| Target (requirements)                                 | Measured                | Test          |
|-------------------------------------------------------|-------------------------|---------------|
| 64 KiB egress, 100-cycle read latency: 1 beat / cycle | 1,024 beats, 1,024 cyc. | perf_egress   |
| the same at eight doorbell phases (all four bank phases): first to last beat <= beats + 2 in each | 1,024 beats in 1,024 cycles in each (0fd8341) | perf_egress_phases |
| doorbell strobe to descriptor AR: at most 4 cycles    | 3 cycles                | perf_doorbell |
| last desc. R beat to first data AR: at most 4         | 4 cycles                | perf_fetch_to_data |
| last egress beat to record AWVALID, no batching: <= 3 | 3 cycles                | perf_cpl      |
| latency class: last desc. R beat to data AR, reads saturated: <= 8 | worst 6 cycles | perf_lat_class |
| latency class, both directions saturated (MM2S, S2MM, MM2MM on 15 channels): <= 8 | worst 4 cycles (10 saturated samples); first sample after a channel joins the class 4 cycles (0fd8341) | lat_class_both |
| latency-class one-burst S2MM packet, TLAST to AWVALID, both directions saturated: <= 8 | worst 6 cycles (8 samples) | lat_class_both |
| latency-class one-burst copy, last R beat to AWVALID, both directions saturated: <= 16 in every sample | worst 15 cycles (10 samples, 8 saturated; 0fd8341) | lat_class_both |
| the same beside a 64 KiB unaligned bulk copy that is issuing: <= 16 in every sample | worst 15 cycles (8 samples); its descriptor's last R beat to data AR worst 4 (target 8, enforced); link-bringup 15 and 4 (4 samples, both enforced) | lat_copy_preempt |
| the same beside an unaligned bulk copy backed up at every stage (WREADY low, AWREADY-low windows), cycles with an AW presented and AWREADY low left out: <= 16 in every sample | worst 15 cycles (21 samples; 5 with 1 to 17 such cycles, raw worst 23); link-bringup 15 (21 samples, none) | lat_copy_stages |
| 32 read bursts in flight | 32 (MM2S, MM2MM and the latency class); 30 with MM2S alone, the lending bound | cov_inflight |
| unaligned copy, 40-cycle read and write latency: >= 0.9 read and 0.9 write beats / cycle (first AR to last B) | 0.946 / 0.947 (lane 5 to 43), 0.932 / 0.932 (lane 61 to 2) | perf_copy |
| the same, egress sink stalled, egress pool held | 0.946 / 0.946, 0.931 / 0.931 | perf_copy_stall |
| S2MM 64 KiB, 100-cycle write latency: first to last ingress beat <= beats + 2 | 1,024 beats, 1,024 cycles | perf_s2mm |
| last write response to record AWVALID, no batching: <= 3 | 3 cycles | perf_s2mm |
| 64 KiB fill at 40-cycle write latency: >= 0.9 write beats / cycle (first AW to last B) | 0.959 (64 KiB + 29 bytes from lane 37); eight fills back to back 0.955 | perf_fill |
| 64 KiB egress beside fills on another channel: first to last beat <= beats + 2 | 1,024 beats, 1,024 cycles (118 fill AWs in that time) | perf_fill_egress |
| three regulated channels (12.5, 6.25, 3.3 bytes / cycle; MM2S, MM2MM, MM2S), 64 KiB each: within 1 % | -0.055 %, -0.034 %, +0.014 %; unregulated channel 101.7 % of the rest; depth bound over every window held (worst 0.9991 of it) | rate_share |
| rate change while running, at the stated point | 4, 16 and 1 bytes / cycle in three phases, exact | rate_change |
| 1 MB/s and full rate | 1 MB/s within -0.043 %; full rate at least 99 % of the port | rate_range |
| regulated S2MM; regulated latency-class channel | 8.000 bytes / cycle; 2.000 bytes / cycle, latency-class data AR within 6 cycles | rate_s2mm, rate_lat_class |
| a regulated channel never blocks an unregulated one | 97.6 % of the rest (target 90 %) with 16-burst regulated packets (7.5 % before admission by packet); link-bringup 91.5 % | rate_block |
| regulated fills (8 bytes / cycle) beside an unregulated copy in their lane: within 1 % | 8.0000 bytes / cycle (-0.000 %) behind 64 KiB copies, the copy 108.5 % of its share; 8.0010 (+0.013 %), 108.6 % with copies of 8 bursts (the lane interleaves fills and copies by write burst) | rate_fill, rate_fill_lane |
| inline CRC32C on: perf_egress, perf_copy, perf_s2mm figures kept | 1,024 beats in 1,024 cycles; 0.946 / 0.947 and 0.932 / 0.932; 1,024 beats in 1,024 cycles, last B to record 3 cycles | perf_egress_crc, perf_copy_crc, perf_s2mm_crc |
| CRC32C check value of "123456789": 0xE3069283, each direction | 0xE3069283 in MM2S, MM2MM (both lanes) and S2MM | crc_smoke, crc_random |
| a channel that becomes MM2MM while the egress sink stalls with lent slots held: first copy AR within 16 cycles of its descriptor | 4 cycles | lbuf_lend_switch |

Each performance test fails when its target is missed (chiplet-io); in link-bringup it
logs the figure only. Logged, not enforced: 64 KiB egress beside copies on three channels,
1,024 beats in 1,228 cycles (perf_copy_egress); sixteen copy descriptors back to back,
0.936 / 0.937 (perf_copy); a one-burst copy of a bulk channel posted while a 64 KiB fill of
another channel writes gets its AW 26 cycles after its last R beat (perf_fill on 3a0cdc7,
logged; 945 when the fill held the lane's writer input for its whole descriptor);
link-bringup copy and fill 0.16 beats per cycle (2
write bursts in flight). `lat_class_lb` enforces the latency-class figure (8 cycles) in
link-bringup, where it measures 4 cycles. `make test` on revision 0fd8341 (through
`.ci/run` on a fresh clone with an empty HOME): 631 passed, 0 failed, no known failure.

Sign-off figures, each run by its make target (revision named):

| Figure (make target)                    | chiplet-io     | link-bringup   | Target     |
|-----------------------------------------|----------------|----------------|------------|
| setup WNS, slow corner, 500 MHz (synth) | -681.1 ps, 22,845 failing endpoints (87acb3a, the ECC and CRC32C RTL; +96.2 ps on 974566d) | +219.8 ps (99ccff2, the gate netlist's synthesis; its reset recovery, -26,531.8 ps on the unbuffered reset net before placement, is not a figure) | >= 0 ps |
| cells, macros (synth)                   | 1,194,203, 55 (87acb3a) | 265,180, 0 (99ccff2) | |
| paths under 300 ps before placement (synth) | 30,130 endpoints on 87acb3a; the failing pairs listed with causes and proposed fixes, the others without a reason each | not reported for 10eeed5 | pipelined or listed with reasons |
| RTL lines (coverage, 0fd8341)           | 99.9 %         | 99.9 %         | 90 %       |
| RTL branches (coverage, 0fd8341)        | 96.9 %         | 98.7 %         | 90 %       |
| covergroup bins hit (coverage, 0fd8341) | 870 of 870     | 650 of 650     | all        |
| proofs, bounded checks, covers and bug runs (formal, 0fd8341) | 238 passed, 0 failed (both configurations) | | all pass |
| mutants (mutants, drawn on 7a36fd9; mutants-eqv) | 30 run in link-bringup: 27 killed (2 by tests written for them), 2 proved equivalent by miters (SymbiYosys, not eqy or mcy), 1 waived | | survivors tested, proved or waived (at most 2) |
| layout, unit by unit (pnr)              | | release RTL with the reset inputs and the crossing timed (99ccff2, port budgets of be1fe48): 11 of 18 units laid out, all routed with 0 DRC and recovery and removal clean, 6 clean (ut_egress, ut_desc_fetch_walk, ut_desc_fetch_ctx, ut_sched, ut_ingress, ut_rd_eng); WC setup misses: ut_lbuf_pkt -22.1 ps, ut_chan_ctl -2.9 ps, ut_lbuf_slots -29.5 ps, ut_pack -156.0 ps, ut_pack_COPY_1 -171.8 ps; ut_regs (3c3a0f7, budgets of 20d9651) -1.5 ps setup, -13.0 ps hold; ut_lbuf_banks, ut_desc_fetch_asm, ut_xfer_seq, ut_cpl, ut_desc_fetch_store, ut_wr_eng not laid out on this RTL | 18 clean |
| netlist tests, mixed3_random and lat_class_both seed 1 (gate) | | not run on the netlist of 99ccff2 (its bench build stopped on missing package files, since added); both passed on the netlist of 10eeed5 | passes |
| netlist from X, control outputs known after reset (xstart) | | 17 of 17 known, 0 X or Z in 425 samples from the reset on (netlist of 99ccff2) | all known |

Details: `doc/synthesis.rst` (synthesis, layout, gate level), `doc/coverage.rst`,
`doc/formal.rst`, `doc/mutants.rst`. Synthesis timing has ideal clocks and no wires.

## Known issues

Version 2.0 is not signed off: the misses below stand.

Tests of the next release's features, and what they do not reach (no test is listed in
`dv/known_issues.list`):

- SEC-DED ECC, random and directed injection (`dv/tests/tests_eccdv.list`): on e73f570
  (tb_top built from that tree, `run_tests.py --only ecc`: 23 passed, 1 known failure)
  `ecc_fatal`, `ecc_every` and `ecc_saturate` (seed 1) pass in both configurations and
  `ecc_random` passed in link-bringup (seeds 1 to 3) and in chiplet-io (seeds 1 and 2);
  chiplet-io seed 3 failed there: its phase-2 single DESC injection for an MM2MM channel
  was not taken, since all eight copy descriptors of its four rounds found the sequencer
  ready and took the store's bypass. The test now posts four long copies at once for that
  case, and `ecc_random` passes in both configurations, seeds 1 to 3 (`run_tests.py
  --only ecc_random` and `.ci/run` on 4b0f48f). The directed `ecc_regs`, `ecc_cpl_xfer`,
  `ecc_cpl_resp`, `ecc_rd`, `ecc_wr` and the
  `ut_ecc` unit bench passed in the same run. `ecc_random` had failed on 8a1213a because
  its one-shot DESC injection had no store write to take: a run with a display bound at
  the prefetch store showed every kept S2MM and MM2MM descriptor taking the bypass (which
  writes nothing, as the fetch page specifies); the test now writes the store with MM2S
  chains, the AR FIFO
  under ARREADY stalls, and expects what the unit pages specify. `ecc_every` found that a
  beat moved from the egress skid to the output register was injected a second time with
  EVERY = 1 (the two inversions cancelled; fixed in ddaf72b). Weak points that remain:
  `ecc_random` bounds CE_CNT of CPL_XFER and CPL_RESP from above only (an injected entry
  or response that goes straight into the head is written and never read back; under its
  traffic most are, e.g. 1 of 5 and 0 of 2 counted in chiplet-io seed 1), so those two
  are counted exactly only by `ecc_cpl_xfer` and `ecc_cpl_resp`; the completion writer
  page says a response taken by the head in its arrival cycle "is not stored first",
  while the RTL writes and pops its slot in that cycle, so a one-shot CPL_RESP injection
  is spent (ARM reads 0) on a word that is never decoded. Not covered by a test: double
  errors in data bits of a fatal control word (the W queue entry, the ingress control
  word: the engine's state may then be inconsistent; `ecc_fatal` uses check bits), the AW
  queues and the W FIFO, EVERY = 1 on DESC, RD, WR, WBUF_CP and the completion queues, and
  the saturation of UE_CNT (65,535 double errors need as many error-halt recoveries).
- The inline CRC32C tests pass in both configurations (`crc_smoke`, `crc_random` seeds 1 to
  3, `perf_egress_crc`, `perf_copy_crc`, `perf_s2mm_crc`, and eight existing random tests
  rerun with the CRC option at seed 11). Not tested: an ingress packet stopped mid-way, or a
  drain or abort while CRC results are in flight.

Misses of a requirement or of an issue's target:

- Rate regulators: a regulated packet of more than 17 bursts still holds its consumer for
  its bursts beyond the debt (admission by packet lets a packet's later bursts go at the
  full rate into a debt below RATE_DEBT, 16 bursts; `rate_block` passes with it: 97.6 % of
  the rest in chiplet-io, 91.5 % in link-bringup, target 90 %); the window bound grows by
  the debt (at most the packet less one burst); S2MM write bursts are still admitted one by
  one, so a regulated S2MM channel whose packet has filled its WR_CREDITS still holds the
  ingress stream.
- Rate regulators, fills: a fill pays its bytes at its fill generator's pick and then writes
  at the full rate; the lane's writer input now interleaves fills and copies of different
  channels by write burst (the copy writer keeps a context per source, `doc/units/wr.rst`,
  fill generator and merge), so a picked fill waits for at most the copy burst in progress
  (`rate_fill` passes in both configurations: chiplet-io 8.0000 bytes per cycle of 8, the
  copy 108.5 % of its share; `rate_fill_lane` 8.0010, 108.6 %). Not synthesized: the
  merge's turn now lies on the path from the sources' flops through the beat multiplexer to
  the copy writer's ready (a turn in the cycle it is decided), and the swap and the
  yield-held beat each cost one cycle per turn; the unit bench of the aligner drives one
  source and never makes the writer swap (the swap is exercised by the top-level tests
  only); the generated port budgets of the unit layouts (`make pnr-budgets`) predate the
  four new ports of `ut_wr_eng` (`cp_wr_yield`, `wr_cp_bound`, `cl_wr_yield`,
  `wr_cl_bound`) and were not regenerated. A fill larger than about 2 MiB less the depth pays
  only down to the bucket's floor (E saturates), so such fills exceed the rate. The formal
  harness ties the fill inputs off (fill pays are checked by `ut_sched_rate_chk` in
  simulation only).
- SEC-DED ECC of the write side (write buffer shares, write-engine queues and B-tracking
  table, ingress registers): the decoders sit in existing read cycles (no added stage).
  Synthesized in chiplet-io on 87acb3a (synthesis bullet below): the ingress beat
  register's control decode misses the clock on its way into the CRC32C tag queues and
  engine, and the W reader's last-beat free into the write buffer's credits misses; the
  B-tracking ECC halt into the channel controller meets (worst +33.2 ps). A poisoned
  write-engine queue entry is fatal (recovery by core reset);
  two uncorrectable B-tracking retires in one cycle halt only the B retire's channel.
- Rate regulators: the window bound is a bounded check of 10 cycles in `make formal`, not
  a proof (its k-induction did not finish in 10 minutes); the level bounds are proved. A
  regulated channel is granted at most once every five cycles: 80 % of the port in
  link-bringup (above the port in chiplet-io).
- Latency-class copy: a latency-class copy burst may take any free latency-reserve slot (in
  link-bringup, `LAT_SLOTS` = 1, it never could, and waited 20,149 to 80,425 cycles behind
  a 64 KiB bulk copy's copy mark); `lat_copy_preempt` now enforces in both configurations
  16 cycles from the last R beat to AWVALID (worst 15) and 8 from the descriptor's last R
  beat to the data AR (worst 4). The reserve's head rule for the egress latency order rests
  on the copy lane freeing its reserve slot without egress (`doc/units/lbuf.rst`, deadlock
  freedom): reasoned, and run in the landing-buffer unit bench and the formal harnesses of
  `ut_sched` and `ut_lbuf_pool`, not proved for the whole design.
- The latency-class copy figure (worst 15 cycles against 16) has one cycle of margin: its
  budget is 12 + q + w cycles, w = 0 to 3 cycles of bank-phase wait and q the cycles the
  burst's last beat waits in its bank's write queue behind other channels' traffic (up to
  2 x WQ_BOUND = 16 by the write-queue bound); latency-class writes have no priority there.
- Preemption cover points (`ut_cov_lcp`, `cg_lane_pre`): one per stage (landing-buffer copy
  read, packers, writers, write buffer, AW arbiter), all hit in both configurations by
  `lat_copy_stages` (the bulk lane backed up behind WREADY low), measured with a coverage
  build of that module alone, not by `make coverage` (not run). The packer, writer and
  write-buffer stages are separate per lane by construction: their points show both lanes'
  beats at the sibling units in one cycle, not a wait. The property that a latency-class
  beat waits behind at most one bulk burst per stage rests on the per-stage assertions of
  the unit checkers (test plan LCP-06); none counts the bulk bursts end to end. The
  AW-arbiter point is thin in chiplet-io: one sample per run (seeds 1 and 2; link-bringup
  21), as the AWREADY-low windows of the test come after the bulk lane's AWs were taken.
- Layout (link-bringup, `make pnr`) is incomplete and misses timing in five units. The
  constraints now time every unit's reset input (recovery and removal, with a port
  budget), the top-level ports with -max 30 % and -min 0, and the register crossing's bus
  paths against one destination period (`doc/synthesis.rst`, constraints); `make synth` and
  `make pnr` fail on a failed constraint check. Port budget table of be1fe48 (`make
  pnr-budgets`; every RTL change of the release but the egress packer's read stream):
  longest path between units 2,108.4 ps through `ut_wr_eng` `wr_seq_plan_pop[1]`, 8 unit
  ports on paths over the period. Laid out on the release RTL with it (revision 99ccff2):
  `ut_egress`, `ut_desc_fetch_walk`, `ut_desc_fetch_ctx`, `ut_sched`, `ut_ingress` and
  `ut_rd_eng` clean at both corners (setup, hold, recovery, removal); every net routed with 0
  DRC and recovery and removal clean in all; WC setup misses: `ut_lbuf_pkt` -22.1 ps (a path
  through the unit, `pop_lat` to `room_eg[1]`; clean on the earlier table), `ut_chan_ctl`
  -2.9 ps (a flop output and its port buffer; +6.6 ps before), `ut_lbuf_slots` -29.5 ps (the
  head registers' outputs, as before), `ut_pack` -156.0 ps (BC -59.7 ps) from
  `lbuf_pack_head` to `pack_lbuf_pop_valid`, a path through the unit whose budgets come from
  the revision before the read-stream gate, `ut_pack_COPY_1` -171.8 ps (BC -78.3 ps) on the
  same path. `ut_regs`, laid out on 3c3a0f7 (the same RTL, the
  table of 20d9651), misses WC setup by 1.5 ps and hold by 13.0 ps (BC 7.1 ps) on two of the
  write engine's ECC event inputs, whose budgets leave no setup room for the hold repair.
  Not laid out on this RTL: `ut_lbuf_banks`, `ut_desc_fetch_asm` and `ut_xfer_seq`
  (started, not finished), `ut_cpl` and `ut_desc_fetch_store` (not started;
  the store's router was killed for lack of memory before), `ut_wr_eng` (past 40,000 cells,
  not split into its blocks); `ut_dma_top` itself holds cells in no layout unit (the rate
  regulator, the fill generators and merges, the CRC32C tags and ports). The reset budget
  is tight: the budget synthesis drives every unit reset pin from one unbuffered cell, so
  the rule gives `rst_n` t = 0.9313 in five units (137 ps for the unit's reset tree and
  recovery); those laid out pass. The assembled design is not timed after layout.
- Synthesis of chiplet-io (`SYN_PATH_ROWS=200 make synth CONFIG=chiplet-io`, 87acb3a, the
  ECC and CRC32C RTL) misses 500 MHz at the slow corner before placement: worst slack
  -681.1 ps, total negative slack -5,533,247.6 ps, 22,845 failing endpoints, 30,130 under
  300 ps; 1,194,203 cells, 55 macros, 183,689.7 um2 (`doc/synthesis.rst`, with the failing
  pairs, their causes as read in the RTL and the proposed RTL changes, none made). The
  worst path is inside a CRC32C engine's stage 1 (a chain of about 45 XOR cells, 51 cells
  in all, where the engine synthesized alone had 20 cells and +819.5 ps); the other misses
  are the fetcher's offer into the store and the sequencer, the completion response
  queues' decode before the record select, the ingress control decode into the CRC32C tag
  queues and engine, the sequencer's write stage 1 and plans into the aligners, the
  landing buffer status, the W reader's credit return, the rate regulator's pay stage and
  the assembly's byte count. Pairs whose RTL did not change lost slack too; that general
  loss was not analysed. The pairs from 0 to 300 ps have no reason written one by one.
  The previous revision measured, 974566d (version 2.0), met the clock (+96.2 ps). The
  latency copy lane's area, from a synthesis of its parts as their own tops: packer
  5,524.8 um2 (42,000 cells), aligner 2,920.8 um2 (24,984 cells), with the write buffer's
  latency RAM about 9,671 um2 (`doc/synthesis.rst`). The
  link-bringup configuration was synthesized on the release RTL (99ccff2, the netlist `make
  gate` builds): WC setup +219.8 ps, 265,180 cells. The RTL changes after 87acb3a (the packers' bank
  read requests, the fill/copy interleave of the copy writers, the ECC cells' common body,
  the ingress CRC32C feed's output register) and those of the release fixes are in no
  finished chiplet-io synthesis: `SYN_PATH_ROWS=200 make synth CONFIG=chiplet-io` on the
  release RTL (4647783) was in ABC's mapping of `ut_dma_top` when this was written (started
  22:47 UTC, beside layouts and test runs), without a result.
- Gate level: not run on the release RTL. On its link-bringup netlist (revision 99ccff2,
  265,180 cells, made by `make gate`) the Verilator build of `make gate` stopped on the
  bench's references to RTL packages that the netlist build did not read (the ECC tests'
  `ut_ecc_pkg`, `ut_lbuf_pkg`, `ut_wr_pkg`; added to `scripts/gate.py` since, not rerun for
  lack of time: about 25 minutes of build). `make xstart` passes on it: all 17 control
  outputs known in 425 samples from the reset assertion on (13 of them X or Z before the
  reset). The last netlist that passed `make gate` is that of 10eeed5 (`mixed3_random` and
  `lat_class_both`). A test that reads RTL nets by
  name (`drain_fetch_race`) stops as not runnable on a netlist.

Weaknesses and limits (no requirement missed):

- A fill and a copy of different channels in one copy lane share its writer input by write
  burst (the merge's switching rule; the checker bounds a waiting source at 2 x BURST_BEATS
  + 4 beats of the other), no longer by descriptor (a one-burst copy of another bulk
  channel had waited 945 cycles behind a 64 KiB fill in perf_fill, 26 cycles now, logged on
  3a0cdc7); a latency-class channel's fills and copies take the latency lane.
- A descriptor of a channel behind one of its fills is accepted only once the fill is
  picked (one fill command register per channel): a copy after a fill gets no read-ahead;
  one-beat fills reach about 0.5 beats per cycle.
- The copy lanes share the landing buffer's copy bank phase, the latency lane first: while
  the latency lane's head slot has written beats it has not read, the bulk lane does not
  read (not measured). The latency lane has 2 write-buffer slots (1 in link-bringup), so a
  long latency-class copy is bound by them and the write latency.
- Channel groups: a group page gives the virtual function every register of its channels,
  QOS and AXI_ATTR included, so it can set their latency class, credits and AxPROT; ring,
  completion and MSI addresses are not range-checked; record and MSI writes of every
  channel share AWID 0 on the descriptor port, so no ID tells their group; the physical
  function's `irq` also follows a group channel's interrupt (only GCTRL.LEVEL_IRQ_EN turns
  it off, for every channel); moving a channel renumbers the group's channels above it
  (change membership while the group is disabled).
- SEC-DED ECC of the completion writer: the two head entries of each channel's transfer
  queue (flops between the queue RAM and the record select) are not protected; a poisoned
  transfer entry's record carries DESC_INDEX, PHASE and USER_TAG as read (the index limited
  to the channel's ring, so the record is written inside its completion ring, but maybe in
  the wrong slot); the response queues' decoders sit in the record cycle: synthesized in
  chiplet-io on 87acb3a, that path misses the clock by up to 545.4 ps (synthesis bullet
  below).
- ECC registers: an ECC halt without a record (ERR_LOG.NO_INDEX) is not logged in the
  group's GERR_LOG; no capability bit tells software which memories are protected.
- Mutants: of the 30 faults drawn once across every unit (revision 7a36fd9), 27 are killed
  (2 by tests written for them, `regs_counters_apart` and `regs_page_alias`), 2 are proved
  equivalent in link-bringup by SymbiYosys miters (`make mutants-eqv`) that assume the
  neighbouring units' rules, not by eqy or mcy as the requirements name (eqy, matching
  unit by unit, found each changed condition not equivalent at the unit's boundary), and 1
  is waived as equivalent by argument (`doc/mutants.rst`). `make mutants` has not been run
  as one command on the current RTL, whose changes moved some of the drawn lines, and is
  not in CI (one bench build per fault takes 8 to 20 minutes).
- Formal: the write engine's AW and W issue (`ut_wr_issue`) is proved by k-induction in
  both configurations on a contract model of its ECC FIFOs (data through, no ECC flags,
  injection low; the codec's clean case is proved at each of their codeword widths), not
  on the ECC FIFOs themselves: a codeword invariant over every entry did not close in 5
  minutes, and the injected and corrected paths of those queues are in no proof. The write
  engine's B tracking and write-buffer credit counters are bounded
  checks only; the landing-slot pool proof (`ut_lbuf_pool`) runs in link-bringup only and
  assumes that a head mark is stable between a grant's decision and its allocation. The W
  order equal to the AW presentation order is asserted in simulation only.
- Coverage: each configuration has a few excluded lines and branches and two excluded bins,
  each with its reason in `dv/coverage/exclusions.list`; the unreachable ones rest on a
  reading of the RTL, not a proof (`doc/coverage.rst`).
- While no channel is MM2MM egress borrows at most `LBUF_LEND_SLOTS` copy-pool slots, so
  MM2S traffic alone holds at most 30 landing slots and 30 reads in flight in chiplet-io.
- The null beat that closes a drained egress packet carries the stored word of the beat
  before it, so an ECC error of that word is counted again when the null beat is accepted
  (ECC_CE_CNT or ECC_UE_CNT of the egress data stage counts one error twice; no data is
  affected): found by a unit-level probe of the egress port, not mended and not in a
  top-level test; the mend would count events only on beats with bytes.
- The write engine counts the grant in flight against the latency-class AW queue's room
  whatever the grant is (a null or dropped pop included), so with one entry queued a
  latency-class data slot may not request in that cycle and a bulk burst granted then can
  reach the AW register one cycle ahead of it: the latency-class burst then waits for that
  one AW (within the write-side figure, `doc/units/wr.rst`).
- While a channel is in the latency class, bulk bursts leave one read-engine entry free;
  latency-class bursts may take every entry, and a channel joining the class then waits for
  one to return. The write-buffer latency reserves cost bulk traffic 2 of 8 slots per share
  in chiplet-io, 1 of 4 in link-bringup.
- The landing buffer's consumers read in fixed bank phases: a packet start or a read gap
  waits up to 3 cycles for its bank (the figures above include it).
- A latency-class egress packet of more bursts than the reserved latency slots may wait
  behind bulk traffic when the bulk slots are scarce.
- A drain of an S2MM channel whose packet is open on the ingress stream ends only when the
  link sends that packet's TLAST.
- link-bringup S2MM, copy and fill are bound by its 2 write bursts in flight.
- Bench: the copy test frame's top-up helpers (`expect_records_topup`,
  `expect_stopped_topup`, `wait_chan_quiet`) wait as long as their top-up period and so
  never top up: `perf_copy_egress`, `lat_class_both`, four `req_*_cp` tests and `fill_mixed`
  run without the background refills they describe.
- Inline CRC32C: the record of a CRC_EN egress descriptor waits in the completion writer
  for its CRC32C, up to `crc32c_lat - 3` cycles (7 in chiplet-io) after the port's
  response, so the 3-cycle record figure (perf_cpl) holds for descriptors without CRC_EN
  only; a hold of every egress beat in the packer's output queue, which would give it
  with CRC_EN too, cost every egress beat 7 cycles and kept a draining channel behind a
  stalled sink (lbuf_lend_drains) and is not used. An S2MM buffer that ends inside an
  ingress beat whose rest goes on into the next buffer gets its CRC32C only with the
  aligner's next operation (the packet's next beat): its record waits for that beat. The
  new logic was synthesized in chiplet-io on 87acb3a only: the engines' stage 1 and the
  tag queues' pops miss the clock (synthesis bullet).
- No test fails. Cases the tests do not reach yet, or reach only in
  part, are listed one a line at the end of `doc/testplan.rst`.
- SEC-DED ECC, read side (landing buffer, prefetch store, AR FIFO, egress data stage; unit
  pages lbuf, fetch, rd, stream): not protected in this version, by decision written in the
  unit pages: the landing buffer's bank write queues and pool word addresses, its packet
  orders, slot table and free list; the egress port's side fields (TKEEP, TLAST, TID,
  descriptor ends and codes); the AR FIFO's channel FIFO and the AR register. The egress
  port's TDATA now passes the ECC decoder after the output register (TVALID, TKEEP, TLAST
  and TID still from flops): the rule "egress starts at flops" holds for TDATA only with
  that decoder, timed before placement only (87acb3a: at least +246.0 ps, not among the
  200 worst pairs). A poisoned egress beat that is not last
  marks the next descriptor that ends after it, also when a descriptor ended exactly at the
  beat's last lane (the port does not know where the ends lie in the beat). A poisoned AR
  FIFO entry stops its channel's reads until the channel is drained or aborted; RUN alone
  does not recover it, and the egress (or copy) consumer waits for that channel's packet
  until then. The directed test `ecc_rd` (dv/tests/tests_ecc_rd.list) passes in both
  configurations (seed 1); the random injection test and model are not part of this work.
