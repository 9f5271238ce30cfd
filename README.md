# Utica-DMA

A 16-channel descriptor-ring DMA engine in SystemVerilog for a chiplet of a multi-die
package. It moves data between the chiplet's memory (AXI4 data port, 512 bits; AXI4
descriptor port, 128 bits) and the die-to-die link adapter (AXI4-Stream egress and ingress,
512 bits) in three directions: memory to egress stream (MM2S), ingress stream to memory
(S2MM) and memory to memory (MM2MM). Software controls it over an APB4 port on its own
clock. Version 2.0 (VERSION register 0x0002_0000) carries the first release's features and
the five of the next release: token-bucket rate regulators, channel groups with register
pages for virtual functions, fill and pattern-write descriptors, SEC-DED ECC with error
injection, and an inline CRC32C per descriptor (VERSION was not raised for the last two: a
2.0 driver does not use their registers and record fields). The release RTL is `rtl/` as at
revision fde955d. The specification is in `doc/` (reStructuredText); the
Release status page holds what was run and the details of the known issues. Version 2.0 is
not signed off while the known issues below hold misses.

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

## Features

Each is tested at the top level by `make test` unless marked *unit bench only* or *not
tested*; the Test plan page gives the tests of each.

- 16 channels (2 in link-bringup), each a descriptor ring in memory with a 64-byte
  descriptor and a 16-byte completion record per descriptor (Formats page).
- APB4 register port on `pclk`, one pulse-and-acknowledge crossing to the core clock,
  PSLVERR on unmapped addresses (Registers page). *Not tested*: the clamps of RING_SIZE, DIR
  and BATCH.SIZE, the CTRL command precedence, the PROD_COUNT wrap at 2**17.
- Descriptor fetcher: doorbell as a cumulative producer index; fetches of 1 to 4
  descriptors that never cross the ring end or 4 KB; up to 8 fetches in flight in any return
  order; phase-bit ownership check; hold until the chain's EOP descriptor is fetched; poll
  timer and partial-chain timeout; range and zero-length checks. After a descriptor read
  error the failing descriptor is fetched again without a doorbell: at CTRL.RUN = 1 after
  the error-halt or, with CONT_ON_ERR, about 4,096 cycles after the error or at the next
  doorbell (Descriptor fetcher page).
- Scheduler: one grant per cycle, 4 priority levels with weighted round-robin, per-channel
  read credits, and a latency class with reserved landing slots (the reservation: *unit
  bench only*) and one read-engine entry kept free of bulk bursts while any channel is in
  the class; the same arbitration core issues the write side's AW, with one write-burst
  entry kept for the latency class.
- Token-bucket rate regulators, one per channel (RATE_CTRL, RATE, RATE_DEPTH): a rate in
  bytes per cycle with 20 fraction bits and a depth in bytes. A read packet (MM2S SOP to
  EOP, one MM2MM descriptor) is admitted at its first burst while the bucket holds the
  largest burst; its later bursts go at the full rate into a debt of less than 16 bursts
  (RATE_DEBT), each burst paying its bytes. S2MM write bursts are admitted one by one; a
  fill descriptor at its fill generator's pick, paying its bytes there. One refill per cycle
  (NUM_CH x the rate); counters of bytes granted and cycles held; the latency class still
  wins the next grant and pays (Channel scheduler page, Rate regulators).
- Sequencer: two-stage 3-D read and write address generators (signed strides), unaligned
  heads and tails, 4 KB and burst-length splits, keyhole (FIXED) source and destination.
- Read engine and landing buffer: 32 read bursts in flight, a landing slot allocated at
  issue (RREADY high out of reset however long the sink stalls), ARID = channel,
  first-failing-beat error capture. Banked one-port SRAM read by three consumers (egress,
  bulk copy lane, latency copy lane; the two copy lanes share the copy bank phase, the
  latency lane first), per-burst ready for bulk copy slots, cut-through reads of
  latency-class slots as their beats are written (*unit bench only*) and of bulk egress
  slots within the egress packer's read stream; slots counted in three pools with head
  reserves; four packet orders (bulk and latency-class egress, bulk and latency-class copy).
- Packers and egress port: pipelined 64-lane byte rotator; the gather descriptors of one
  packet joined without gaps, TKEEP all ones but on the last beat, TLAST only there. TVALID,
  TKEEP, TLAST and TID from flops, TDATA from the output register through the ECC decoder;
  each packer registers its output queue's pop, so no sink ready reaches the landing
  buffer's reads in the same cycle (these two are design properties: *not tested*).
- Ingress port and write engine (S2MM): TDEST routing, drop mode, TKEEP format errors; a
  pipelined write aligner per writer (ingress, bulk copy, latency copy); a burst issued only
  when its slot is complete; W without gaps; WSTRB for partial and keyhole words; 16 bursts
  between AW and B; a latency-class AW queue served first. A packet that ends early
  completes its descriptor with EOP = 1, a buffer that fills first with EOP = 0. AW and W
  come from flops (a design property: *not tested*).
- Memory-to-memory copy (MM2MM) on two lanes: bulk channels on the bulk copy lane,
  latency-class channels on the latency copy lane (its own packer, aligner, write-buffer
  slots and RAM), so a latency-class copy never waits for a bulk copy at the landing-buffer
  read, the packer, the aligner or the write buffer, and at the AW arbiter for at most the
  AW in the AW register. The record code is the first failure in transfer order, byte by
  byte.
- Fill and pattern-write descriptors (OPCODE 1 on MM2MM channels): a 3-D destination
  written with a constant byte, a repeated 64-bit pattern or an incrementing 32-bit pattern,
  without a read; a fill generator and merge in front of each copy lane's writer, in
  descriptor order with the channel's copies (Formats page, Fill descriptors).
- Channel groups (8, 2 in link-bringup): the physical function assigns channels to groups
  (GRP_MAP0/1, changed only while the channel is stopped) and enables groups; each group has
  a 4 KiB page with its channels numbered from 0, a cause register, an error log and its own
  level line `irq_grp[g]` (Registers page, Channel groups).
- Completion writer: records in descriptor order per channel, written only after the sink
  accepted the descriptor's last beat or after its last write response; batching of up to 8
  records under a timeout; interrupt coalescing by count and timer; MSI write and level
  interrupt.
- SEC-DED ECC (Hsiao code, stored beside the data in the same RAM word or flops: 8 check
  bits per 64-bit codeword, fewer on a shorter one) on the landing-buffer banks, both
  write-buffer shares, the descriptor prefetch store, the completion transfer and response
  queues, the read engine's AR queue, the write engine's queues and B-tracking table, and
  the ingress and egress data registers; decoded in the existing read cycles. A single-bit
  error is corrected and counted; a double-bit error poisons the data: its descriptor
  completes with ECC_UNCORR and the channel error-halts; a poisoned control entry halts its
  channel, or sets GERR.ECC_FATAL where the channel is not known. Per memory a corrected and
  an uncorrected counter, the last error address and an injection control (one or two bits,
  next write or every write) (Registers page, SEC-DED ECC; Common cells page, SEC-DED ECC).
  *Not tested*: double errors in data bits of a fatal control word, the AW queues and the W
  FIFO, EVERY = 1 on DESC, RD, WBUF_CP and the completion queues, the saturation of
  UE_CNT.
- Inline CRC32C per descriptor (CRC_EN, CRC_CMP, CRC_EXPECT): 64 bytes per cycle, one engine
  at the egress packer's output, one at each copy packer's output and one at the ingress
  aligner's input, with partial beats and several descriptor ends in one beat; the CRC32C in
  the record (CRC_VALID, bits 95:64), CRC_MISMATCH under every other code (Formats page,
  Inline CRC32C; Inline CRC32C engine page).
- Channel control: run, halt (closes an open packet on its last byte), drain, abort (drain
  and ring reset of one channel; a packet left open on the egress stream is closed by one
  null beat with the packet's TID, also when the command lands on its first beat),
  error-halt with the failing descriptor logged, recovery without a core reset.
- Independent resets: `rst_n` or `presetn` may be asserted alone (Integration page, Resets).

## Configurations

| Parameter             | chiplet-io (main)                             | link-bringup (smallest) |
|-----------------------|-----------------------------------------------|-------------------------|
| channels, groups      | 16, 8                                         | 2, 2                    |
| data port, streams    | 512 bits                                      | 64 bits                 |
| addresses             | 48 bits                                       | 32 bits                 |
| descriptor port       | 128 bits                                      | 64 bits                 |
| read / write bursts   | 32 / 16                                       | 4 / 2                   |
| burst length          | 8 beats                                       | 4 beats                 |
| landing buffer        | 16 KiB                                        | 512 bytes               |
| landing pools (slots) | 2 latency, 10 copy, 20 egress                 | 1, 4, 11                |
| write buffer (slots)  | 8 KiB: 8 ingress, 6 bulk copy, 2 latency copy | 256 bytes: 4, 3, 1      |
| prefetch per channel  | 4                                             | 2                       |
| descriptor fetches    | 8 in flight                                   | 2 in flight             |

`rtl/chiplet_io.f` and `rtl/link_bringup.f` are the file lists; the parameter sets are in
`rtl/pkg/ut_cfg_pkg.sv` (selected by the define `UT_CFG_LINK_BRINGUP`).

## Build and test

Test command (what CI runs, through `.ci/run`):

```
make lint test elab coverage formal
```

- `make lint`: Verilator `-Wall` and slang on both configurations with the checkers, the
  Verible format check of every SystemVerilog file, and the C driver checked as C99
  (`-fsyntax-only`). Waivers, each with its reason: `lint/verilator.vlt` and `lint_off`
  comments at the line.
- `make test`: the unit benches of `dv/unit/unit.list` and the top-level tests of
  `dv/tests/tests.list` and every `dv/tests/tests_*.list`, both configurations, fixed seeds,
  random initial state, assertions on (`scripts/run_tests.py`). A run listed in
  `dv/known_issues.list` is reported as a known failure; a listed run that cannot build or
  times out fails. The list is empty: no test fails.
- `make elab`: Yosys `read_slang` of the whole design in both configurations: no latch, no
  combinational loop, no undriven or multiply driven net.
- `make coverage`: line, branch and covergroup coverage of every top-level test list in both
  configurations against 90 % lines, 90 % branches and every bin not excluded
  (`dv/coverage/exclusions.list`, each with its reason).
- `make formal`: the SymbiYosys tasks of `dv/formal/` and every deliberate test bug of
  `scripts/formal.py`, each applied to a copy.

On revision 16f78c3 (the release RTL of fde955d with its tests and pages) `.ci/run` on a
fresh clone with an empty HOME passed every target: test 639 passed, 0 failed; formal 238
passed, 0 failed; coverage in the sign-off table below. On 4e473b3 (the same RTL; three ECC
tests call shared helpers of their base) it passed again with the same counts and coverage
figures.

Outside CI, each by its make target: `make mutants` (the one-line faults of
`dv/mutants/mutants.list`), `make mutants-eqv` (the equivalence proofs of two of them),
`make synth` (synthesis and timing), `make pnr-budgets` and `make pnr UNIT=<unit>`
(link-bringup unit layouts), `make gate` (top-level tests, `GATE_TEST`, on the synthesized
link-bringup netlist) and `make xstart` (that netlist from X in Icarus Verilog).

Tools: Verilator 5, slang, Verible, Yosys with `read_slang`, SymbiYosys with yices and abc,
Python 3, a C compiler, Icarus Verilog (`make xstart`), and the OpenROAD flow scripts with
the asap7 platform (`FLOW_HOME`: its Liberty files for the macro black boxes of `make elab`,
its cell models for `make gate` and `make xstart`).

## Measured results

chiplet-io, `make test` in `.ci/run` of revision 16f78c3 (the release RTL): each target
below is enforced by its test in chiplet-io, so that run met every one of them, and every
figure below was read from its logs (crc_smoke and crc_random check the value and do not
print it). Targets: (req.) the requirements' figure, also where the test adds a condition;
(spec.) the specification's.

```
Test                Figure                          Target             Measured              Rev.
------------------  ------------------------------  -----------------  --------------------  -------
perf_egress         64 KiB egress, 100-cycle read   1 beat / cycle     1,024 beats in        16f78c3
                    latency                         (req.)             1,024 cycles
perf_egress_phases  the same at eight doorbell      1 beat / cycle     1,024 beats in        16f78c3
                    phases (all four bank phases),  (req.):            1,024 cycles in each
                    first to last beat              <= beats + 2 in
                                                    each
perf_doorbell       doorbell strobe to descriptor   <= 4 cycles        3 cycles              16f78c3
                    AR                              (req.)
perf_fetch_to_data  last descriptor R beat to       <= 4 cycles        4 cycles              16f78c3
                    first data AR                   (req.)
perf_cpl            last egress beat to record      <= 3 cycles        3 cycles              16f78c3
                    AWVALID, no batching            (req.)
perf_s2mm           last write response to record   <= 3 cycles        3 cycles              16f78c3
                    AWVALID, no batching            (req.)
perf_lat_class      latency class: last descriptor  <= 8 cycles        worst 6 cycles        16f78c3
                    R beat to data AR, reads        (req., which asks
                    saturated                       both directions)
lat_class_both      the same, both directions       <= 8 cycles        worst 4 cycles;       16f78c3
                    saturated (MM2S, S2MM, MM2MM    (req.)             first sample after a
                    on 15 channels) [1]                                join 4
lat_class_both      latency-class one-burst S2MM    <= 8 cycles        worst 6 cycles (8     16f78c3
                    packet, TLAST to AWVALID, both  (spec.)            samples)
                    directions saturated
lat_class_both      latency-class one-burst copy,   <= 16 cycles in    worst 15 cycles (10   16f78c3
                    last R beat to AWVALID, both    every sample       samples, 8
                    directions saturated            (spec.)            saturated)
lat_copy_preempt    the same beside a 64 KiB        <= 16 cycles in    worst 15 cycles (8    16f78c3
                    unaligned bulk copy that is     every sample       samples)
                    issuing [2]                     (spec.)
lat_copy_stages     the same beside an unaligned    <= 16 cycles in    worst 15 cycles (21   16f78c3
                    bulk copy backed up at every    every sample       samples)
                    stage [3]                       (spec.)
cov_inflight        read bursts in flight           32 (req.)          32 (MM2S, MM2MM and   16f78c3
                                                                       the latency class);
                                                                       30 with MM2S alone,
                                                                       the lending bound
perf_copy           unaligned copy, 40-cycle read   >= 0.9 read and    0.946 / 0.947,        16f78c3
                    and write latency, first AR to  0.9 write beats /  0.932 / 0.932
                    last B [4]                      cycle (req.)
perf_copy_stall     the same, egress sink stalled,  >= 0.9 / 0.9       0.946 / 0.946,        16f78c3
                    egress pool held                (req.)             0.931 / 0.931
perf_s2mm           S2MM 64 KiB, 100-cycle write    <= beats + 2       1,024 beats in        16f78c3
                    latency, first to last ingress  (spec.)            1,024 cycles
                    beat
perf_fill           64 KiB fill, 40-cycle write     >= 0.9 write       0.959; eight fills    16f78c3
                    latency, first AW to last B     beats / cycle      back to back 0.955
                    [5]                             (spec.)
perf_fill_egress    64 KiB egress beside fills of   1 beat / cycle     1,024 beats in        16f78c3
                    another channel, first to last  (req.):            1,024 cycles (118
                    beat                            <= beats + 2       fill AWs meanwhile)
rate_share          three regulated channels,       within 1 %         -0.055 %, +0.024 %,   16f78c3
                    12.5, 6.25, 3.3 bytes / cycle,  (spec.)            +0.014 %
                    64 KiB each [6]
rate_change         rate changed while running, 4,  each phase at its  exact in the three    16f78c3
                    16, 1 bytes / cycle             rate from the      phases
                                                    stated point
                                                    (spec.)
rate_range          1 MB/s; full rate               within 1 %; the    -0.043 %; at least    16f78c3
                                                    port (spec.)       99 % of the port
rate_s2mm           regulated S2MM channel, 8       within 1 %         8.000 bytes / cycle   16f78c3
                    bytes / cycle                   (spec.)
rate_lat_class      regulated latency-class         within 1 %; data   2.000 bytes / cycle;  16f78c3
                    channel, 2 bytes / cycle        AR <= 8 cycles     data AR within
                                                    (spec.)            6 cycles
rate_block          unregulated channel beside a    >= 90 % of the     97.8 %; link-bringup  16f78c3
                    regulated one's 16-burst        rest of the port   92.0 %
                    packets                         (spec.)
rate_fill,          regulated fills, 8 bytes /      within 1 %         8.0000 and 8.0010     16f78c3
rate_fill_lane      cycle, beside an unregulated    (spec.)            bytes / cycle
                    copy in their lane [7]
perf_egress_crc,    perf_egress, perf_copy and      the figures        the same figures      16f78c3
perf_copy_crc,      perf_s2mm with the inline       without it
perf_s2mm_crc       CRC32C on [8]                   (spec.)
crc_smoke,          CRC32C of "123456789", each     0xE3069283         0xE3069283 in MM2S,   16f78c3
crc_random          direction                       (spec.)            MM2MM (both lanes)
                                                                       and S2MM
lbuf_lend_switch    a channel made MM2MM while the  <= 16 cycles       4 cycles              16f78c3
                    sink stalls with lent slots     after its
                    held: its first copy AR         descriptor
                                                    (spec.)
```

- [1] 10 samples saturated by the test's rule (landing slots and W beats, not every
  read-engine entry).
- [2] Its descriptor's last R beat to data AR: worst 4 cycles (target 8, spec.); link-bringup
  15 and 4 (4 samples, both enforced).
- [3] WREADY low and AWREADY-low windows; the cycles with an AW presented and AWREADY low are
  left out: 5 samples had 1 to 17 such cycles, raw worst 23; link-bringup worst 15 (21
  samples, none).
- [4] Source lane 5 to destination lane 43, then lane 61 to 2.
- [5] 64 KiB + 29 bytes from lane 37.
- [6] MM2S, MM2MM, MM2S; the unregulated channel 101.7 % of the rest; the depth bound held
  over every window (worst 1.0000 of it).
- [7] rate_fill behind 64 KiB copies: 8.0000 (-0.000 %), the copy 108.5 % of its share;
  rate_fill_lane with copies of 8 bursts: 8.0010 (+0.013 %), 108.6 %.
- [8] 1,024 beats in 1,024 cycles; 0.946 / 0.947 and 0.932 / 0.932; 1,024 beats in 1,024
  cycles, last B to record 3 cycles.

In link-bringup the performance tests log their figures; `lat_class_lb` (4 cycles, target
8), `lat_copy_preempt`, `lat_copy_stages`, `lbuf_lend_switch` and `rate_block` enforce
theirs there too. Logged, not enforced: 64 KiB egress beside copies on three channels, 1,024
beats in 1,228 cycles (perf_copy_egress); sixteen copy descriptors back to back, 0.936 /
0.937 (perf_copy); a one-burst copy of a bulk channel posted while a 64 KiB fill of another
channel writes gets its AW 26 cycles after its last R beat (perf_fill); link-bringup copy
and fill 0.16 beats per cycle (all read from the same run).

## Sign-off figures

Each run by its make target, on the revision named. Synthesis timing has ideal clocks and no
wires. Details: the Synthesis and timing page (synthesis, layout, gate level), the Coverage,
Formal proofs of the control blocks and Mutation testing of the RTL pages, and the Release
status page.

```
Figure (make target)      chiplet-io                  link-bringup                    Target
------------------------  --------------------------  ------------------------------  --------------
setup WNS, slow corner,   -642.9 ps, 24,987 failing   +204.3 ps (fde955d, the gate    >= 0 ps (req.)
500 MHz (synth)           endpoints (fde955d, the     netlist's synthesis; its reset
                          release RTL; -665.4 ps on   recovery, -26,604.3 ps on the
                          dc12d37, -681.1 ps on       unbuffered reset net before
                          87acb3a, +96.2 ps on        placement, is not a figure)
                          974566d)
cells, macros (synth)     1,205,649, 55 (fde955d)     265,181, 0 (fde955d)
paths under 300 ps        33,331 endpoints on         663 endpoints (fde955d),        pipelined or
before placement (synth)  fde955d; the failing pairs  without a reason each           listed with
                          of 87acb3a and fde955d                                      reasons
                          listed with causes and                                      (spec.)
                          proposed fixes, the others
                          without a reason each
RTL lines (coverage,      99.9 %                      99.9 %                          90 % (req.)
16f78c3)
RTL branches (coverage,   97.0 %                      98.8 %                          90 % (req.)
16f78c3)
covergroup bins hit       870 of 870                  650 of 650                      all (req.)
(coverage, 16f78c3)
proofs, bounded checks,   238 passed, 0 failed (both                                  all pass
covers and bug runs       configurations)                                             (req.)
(formal, 16f78c3)
mutants (mutants, drawn                               30 run in link-bringup: 27      a survivor
on 7a36fd9, run on                                    killed (2 by tests written for  gets a new
ebfd15c and, the                                      them after they survived), 2    test or an eqy
survivors, on 4498bdb;                                proved equivalent by miters     or mcy proof;
mutants-eqv)                                          (SymbiYosys, not eqy or mcy),   at most 2
                                                      1 waived                        waived (req.)
layout, unit by unit                                  release RTL (7c6e64f, 2c64909,  18 clean
(pnr)                                                 fde955d; port budgets of        (req.)
                                                      220bd12): 15 of 18 units laid
                                                      out, all routed with 0 DRC; 7
                                                      clean (ut_chan_ctl, ut_sched,
                                                      ut_desc_fetch_ctx, ut_egress,
                                                      ut_rd_eng, ut_desc_fetch_walk,
                                                      ut_cpl +29.8 ps); WC setup
                                                      misses: ut_ingress -4.7 ps,
                                                      ut_pack -23.5 ps,
                                                      ut_pack_COPY_1 -62.9 ps,
                                                      ut_lbuf_slots -29.5 ps,
                                                      ut_desc_fetch_asm -35.8 ps,
                                                      ut_desc_fetch_store -201.6 ps;
                                                      hold: ut_regs -19.2 ps;
                                                      removal: ut_lbuf_pkt -5.6 ps;
                                                      ut_lbuf_banks, ut_xfer_seq,
                                                      ut_wr_eng not laid out
netlist tests,                                        all three pass on the netlist   pass (req.)
mixed3_random,                                        of fde955d (the release RTL;
lat_class_both and                                    265,181 cells)
perf_copy_stall seed 1
(gate)
netlist from X, control                               17 of 17 known, 0 X or Z in     all known
outputs known after                                   425 samples from the reset on   (req.)
reset (xstart)                                        (netlist of fde955d)
```

## Known issues

No test fails: `dv/known_issues.list` is empty. Each line gives the miss or weakness and its
reason; the page and section named hold the figures and details.

- **Miss (req.)** chiplet-io misses 500 MHz after synthesis by 642.9 ps (fde955d): a CRC32C
  engine's stage 1 and other deep pairs, among them the completion writer's record path and
  the B tracking's retire, both deeper by the mends of poisoned entries; RTL changes
  proposed, none made; the report's clk-to-pclk crossing check had not ended (Release
  status, Synthesis).
- **Miss (req.)** Layout, second attempt: 8 of the 15 units laid out miss setup, hold or
  removal by 4.7 to 201.6 ps, on paths whose port budgets leave too little; ut_pack_COPY_1
  and ut_regs need RTL changes (a path longer than the period) (Release status, Layout).
- **Miss (req.)** Layout: ut_lbuf_banks, ut_xfer_seq (stopped by the machine's memory)
  and ut_wr_eng (past 40,000 cells, not split) have no layout of the release RTL;
  ut_dma_top's own cells are in no unit; the assembled design is not timed (Release
  status, Layout).
- **Miss (req.)** `make mutants` is not in CI and has not run as one command on the current
  RTL: it builds the bench once per fault (Mutation testing of the RTL, What was run).
- **Miss (req.)** The two equivalent mutants are proved by SymbiYosys miters, not eqy or mcy:
  they are equivalent only under the neighbouring units' rules (Release status, Mutants).
- **Miss (req.)** CI aims at half an hour: `.ci/run` of 4e473b3 took 55 minutes on six
  cores of a machine shared with a synthesis run (Release status, What was run).
- **Miss (req.)** Egress TDATA does not start at flops: the ECC decoder follows the output
  register (87acb3a, before placement: at least +246.0 ps) (Release status, SEC-DED ECC).
- **Miss (req.)** A CRC_EN egress descriptor's record waits for its CRC32C up to 7 cycles after
  the port's response: the 3-cycle figure holds without CRC_EN (Release status, Inline CRC32C).
- **Not built** SEC-DED ECC leaves parts of the landing buffer, the egress side fields, the AR
  FIFO's channel FIFO and the completion queue heads unprotected (Release status, SEC-DED ECC).
- **Defect** The null beat that closes a drained egress packet repeats its last word's ECC
  event: EGR's ECC_CE_CNT or ECC_UE_CNT counts one error twice (Release status, SEC-DED ECC).
- **Defect** A one-shot CPL_RESP injection can land on a response that the head takes in its
  arrival cycle, a word never decoded (Release status, SEC-DED ECC).
- **Miss (spec.)** A regulated packet of more than 17 bursts holds its consumer beyond the
  debt; a regulated S2MM channel can hold the ingress stream (Release status, Rate regulators).
- **Miss (spec.)** A fill larger than about 2 MiB less the depth exceeds its rate: it pays only
  down to the bucket's floor (Release status, Rate regulators).
- **Weak check** The regulator's window bound is a bounded check of 10 cycles in link-bringup,
  not a proof; the harness ties the fill inputs off (Release status, Formal).
- **Weak check** `ut_wr_issue` is proved on a contract model of its ECC FIFOs; B tracking and
  write-buffer credits have bounded checks only (Release status, Formal).
- **Weak check** No unit bench makes the copy writer swap between a fill and a copy; the path
  through the merge misses in chiplet-io (Release status, Copy lanes and fills).
- **Weak check** The latency reserve's head rule for the egress latency order is reasoned and
  run, not proved for the whole design (Release status, Latency class).
- **Weak check** A latency-class copy beat's wait behind bulk bursts is asserted per stage,
  not end to end; the AW-arbiter cover point is thin (Release status, Latency class).
- **Weak check** `lat_class_both` counts a sample as saturated on landing slots and W beats,
  not on read-engine entries (3 to 4 free at each arrival) (Test plan, Gaps).
- **Weak check** The copy frame's top-up tasks never top up while they wait, so several copy
  tests lack the background refills they describe (Release status, What is not tested).
- **Weak check** The exclusions of unreachable lines, branches and bins rest on a reading of
  the RTL, not a proof (Coverage page, Exclusions).
- **Not tested** SEC-DED ECC: the cases marked under Features; `ecc_random` bounds two counters
  from above only (Release status, What is not tested).
- **Not tested** Inline CRC32C: an ingress packet stopped mid-way; a drain or abort while
  CRC32C results are in flight (Release status, What is not tested).
- **Not tested** The further cases listed one a line in the Test plan page, section Gaps.
- **Limit** The latency-class copy figure has one cycle of margin (15 of 16): its last beat
  can wait in a bank write queue behind other channels (Release status, Latency class).
- **Limit** Latency-class bursts may take every read-engine entry; a bulk AW may go one cycle
  ahead of a latency-class one; reserves cost bulk slots (Release status, Latency class).
- **Limit** A latency-class egress packet of more bursts than the reserved slots may wait
  behind bulk traffic when bulk slots are scarce (Release status, Latency class).
- **Limit** A regulated channel is granted at most once every five cycles: 80 % of the port in
  link-bringup (Release status, Rate regulators).
- **Limit** A channel resumed from an error-halt inside a regulated packet admits its next
  packet by the debt rule: one packet over, within RATE_DEBT (Release status, Rate regulators).
- **Limit** The bulk copy lane reads a slot on ready: 4 cycles lost at its second slot at one
  bank alignment in four (Release status, Copy lanes and fills).
- **Limit** A fill and a copy of different channels share their lane's writer by write burst;
  a copy behind a fill of its channel gets no read-ahead (Release status, Copy lanes and fills).
- **Limit** The copy lanes share the copy bank phase, the latency lane first; the latency lane
  has 2 write-buffer slots (1 in link-bringup) (Release status, Copy lanes and fills).
- **Limit** SEC-DED ECC: a poisoned AR FIFO entry stops its channel's reads until a drain or
  abort; a poisoned write-engine queue entry needs a core reset (Release status, SEC-DED ECC).
- **Limit** SEC-DED ECC: a poisoned egress beat may mark a later descriptor; a poisoned
  completion transfer entry's record may land in a wrong slot of its ring, and its IRQ flag
  and MM2S BYTES, used as read, may shift the interrupt coalescing count by one and CNT_BYTES
  (Release status, SEC-DED ECC).
- **Limit** SEC-DED ECC: two uncorrectable B-tracking retires in one cycle may leave the
  later one's channel running when its descriptor had already failed; a draining channel's
  poisoned entry logs ERR_LOG (Release status, SEC-DED ECC).
- **Limit** ECC registers: an ECC halt without a record is not in the group's GERR_LOG; no
  capability bit lists the protected memories (Release status, SEC-DED ECC).
- **Limit** A group page gives its virtual function every register of its channels (QOS,
  AXI_ATTR included), with no range check of addresses (Release status, Channel groups).
- **Limit** Channel groups: record and MSI writes share AWID 0; the physical function's `irq`
  follows group channels; a move renumbers channels (Release status, Channel groups).
- **Limit** A drain of an S2MM channel whose packet is open on the ingress stream ends only at
  that packet's TLAST (Release status, Other limits).
- **Limit** link-bringup S2MM, copy and fill are bound by its 2 write bursts in flight (0.16
  beats per cycle) (Release status, Other limits).
- **Limit** MM2S traffic alone holds at most 30 landing slots and 30 reads in flight in
  chiplet-io, the copy pool's lending bound (Release status, Other limits).
- **Limit** Landing-buffer consumers read in fixed bank phases: a packet start or read gap
  waits up to 3 cycles for its bank, within the figures (Release status, Other limits).
