Mutation testing of the RTL
===========================

Purpose
-------

This page shows how many one-line faults in the RTL the test suite finds, on lines that were
drawn at random rather than chosen. Every mutant below is a **deliberate test bug**: it is
applied by ``scripts/mutants.py`` to a **copy** of ``rtl/`` and ``dv/`` under
``build/mutants/<id>/``, never to the repository itself, and it is not a switch, parameter or
define of the product. The faults of :doc:`dv_faults` were chosen by hand; none of them is
reused here. The table is one draw, made on revision 7a36fd9, with the write engine (``wr``)
among the units.

Drawing the lines
-----------------

The candidates are the logic lines of the units ``regs``, ``ctl``, ``fetch``, ``sched``,
``seq``, ``rd``, ``lbuf``, ``pack``, ``wr``, ``stream`` and ``cpl`` (every
``rtl/<unit>/*.sv`` except the checkers ``*_chk.sv`` and the packages ``*_pkg.sv``), without
comments, declarations, module port lists, instance connections, generate structure and
elaboration checks, as ``candidates()`` of the script selects them: 3,483 lines in the
revision the draw was made from (7a36fd9). They were drawn once:

.. code-block:: sh

   python3 scripts/mutants.py --rev 7a36fd9 --candidates \
     | shuf --random-source=<(yes 1) -n 100

The draws were taken in order. A draw was kept when it admits a meaningful one-line fault
whose old text occurs once in its file, until 15 control lines (conditions, counters, state,
pointers, valid and busy flags, handshakes) and 15 datapath lines (addresses, data, codes,
fields, register decode and contents) were kept. Draws 1 to 36 were used; 6 of them were not
kept, for the reasons that the header of ``dv/mutants/mutants.list`` gives per draw:

* the line is a declaration or holds no logic (draw 12, an enumeration item; draw 24, a
  continuation line of a constant; draw 15, the opening brace of a concatenation);
* the line is an elaboration-time parameter check (21, 28);
* the same text is on another line of the file, so the old text would not be unique (18).

No draw was skipped because its half was full: the 15th control line was draw 35 and the 15th
datapath line draw 36. The kept lines fall on five of the eleven units: regs 9 (the APB front
end included), wr 7, lbuf 6, fetch 4 and cpl 4; no line of ``ctl``, ``sched``, ``seq``,
``rd``, ``pack`` or ``stream`` was drawn. Six lines are in the landing buffer (``ut_lbuf.sv``,
``ut_lbuf_pool.sv``, ``ut_lbuf_pkt.sv``); their old texts are whole statements that occur
once in their files. In the ``rtl/`` of the current revision each of the 30 old texts occurs
exactly once in its file (read with whitespace condensed, not run: the line numbers of the
table are those of the draw).
``dv/mutants/mutants.list`` holds each fault as its old and new text with the line it was
drawn on.

Running a mutant
----------------

``python3 scripts/mutants.py`` (``make mutants``) takes ``rtl/`` and ``dv/`` of the work tree,
or of a revision with ``--rev``, into ``build/mutants/src/`` and then, for every mutant of the
list:

1. copies them to ``build/mutants/<id>/`` and replaces the old text by the new one there; the
   mutant is invalid if the old text does not occur exactly once in its file (a text that
   has moved to another line is only noted);
2. builds ``tb_top`` with the Verilator options of ``scripts/run_tests.py`` (``--timing
   --assert --x-assign unique --x-initial unique``, ``-CFLAGS -O1``, the configuration's file
   list, the checkers bound to the units and ``dv/dv.f``; ``--main --exe`` and then ``make -j
   2``, which is ``--binary`` split in two), in the smallest configuration that has the line:
   link-bringup for all 30 (no drawn line sits in a generate branch that only chiplet-io
   elaborates). Before ``make`` runs, every generated file that equals the unmodified copy's
   takes that copy's time stamp and compiled objects, so only the files that the fault
   changed are compiled again; where the fault changes the model's signal set (its main
   header), every file is compiled again;
3. runs the mutant's first test (the ``test`` field of the list), then, while the mutant
   survives, every other run of ``dv/tests/tests.list`` and ``dv/tests/tests_*.list`` for that
   configuration in list order, then the runs of ``dv/unit/unit.list`` for that configuration
   whose bench instantiates the mutant's unit, built in the same way, until one run kills it.
   Each run has the plusargs of ``scripts/run_tests.py`` (``+verilator+seed+N
   +verilator+rand+reset+2 +UT_SEED=N``, ``+UT_TEST=<name>`` for ``tb_top``) and its 900 s
   wall-clock limit.

A run counts only when the unmodified copy (``build/mutants/ref/``, built first and run the
same way) passes it; the runs of ``dv/known_issues.list`` fail there and are left out. A
mutant is **killed** by the first failure event of a run in time: a ``RESULT: FAIL`` line (a
scoreboard, a test check, or the cycle watchdog of the bench) or an assertion of a checker
bound to a unit. It **survives** when every counted run passes. A build error, or an old text
that does not occur once, makes it **invalid**; a wall-clock time-out is no kill. The number
of builds and simulations at once is taken from the cores (``nproc``): a quarter of them
builds (each ``make -j 2``), half of them simulations; the reference build, which comes
first, uses half of the cores. The script prints one line per mutant and a summary, and exits
1 when a mutant survives without an equivalence proof or a waiver in the list, or is invalid.
With ``--first-only`` only each mutant's first test runs (step 3 stops after it); a mutant
that passes it is reported as surviving that test alone, not the suite.

Equivalence proofs
------------------

A survivor whose fault cannot change what the product does is proved equivalent by a
harness in ``dv/mutants/eqy/<id>/``, run by ``python3 scripts/mutants_eqv.py``
(``make mutants-eqv``) into ``build/mutants_eqv/<id>/``. The script copies the file of the
mutant's line, replaces the old text by the new one there (exactly once, as above) and
renames its module ``<module>_mut``, so that the product's module and the mutant stand side
by side in one proof; the harness's ``.sby`` file reads that copy. Every task must say PASS.
Then the control: the fault that ``dv/mutants/eqy/<id>/control`` names (another mutant of the
same file, one the suite kills, or an old and a new text of that file where the list has no
other mutant) is put in the copy in place of the mutant's, and every task must find a
counterexample, which shows that the harness tells a real difference. A
failed, undecided or timed-out proof, a control not told apart, a missing tool or file is a
failure. The list's ``equivalent`` field of the mutant names the proof.

The faults that survived here change a unit's outputs for some inputs at the unit's ports,
and are equivalent only in the product, because of what the neighbouring units never do. So
eqy, which matches the two designs net by net and proves each partition between matched nets
from free inputs, cannot prove them: run on the landing-slot pool proof's harness with the
product's and the mutant's ``ut_lbuf_pool`` (link-bringup, strategy ``sby``, engine ``abc
pdr``; stopped after 10 minutes), it had found the partition of the changed condition not
equivalent (its inputs, the held
counts and the head marks, are free there). The harnesses are therefore miters proved with
SymbiYosys (``abc pdr``; eqy's ``sby`` strategy runs the same tool on its partitions): the
mutant's copy gets the inputs of the product's module, its outputs go nowhere else, and the
miter asserts in every cycle out of reset that they equal the product's, while the inputs
follow the neighbouring units, either the product's own neighbours (the copy bound into an
existing proof harness that closes the unit with them) or their rules written as
assumptions, each with the specification section it comes from. This is not eqy or mcy,
which the requirements name; the proof holds under the harness's assumptions.

Results
-------

The table is the list of revision 7a36fd9 (the draw). Kind: C control, D datapath. File and
line are those of the draw; whitespace of the old and new text is shown condensed. Every
entry has been run, in link-bringup (see "What was run and what was not"): 30 of 30, **27
killed** (two of them by tests written for them after they had survived), **2 proved
equivalent**, **1 waived**, 0 invalid. No mutant survives without a proof or a waiver, but
``make mutants`` has not been run as one command on any revision this page records (it would
run every mutant again); it is not part of CI.

.. list-table::
   :header-rows: 1
   :widths: 14 18 4 34 30

   * - Id
     - File:line
     - Kind
     - Old text -> new text (deliberate test bug, on a copy)
     - Outcome (link-bringup)
   * - wbt-desc-eop-inverted
     - ``wr/ut_wr_issue.sv:239``
     - D
     - ``iss_bt_push.desc_eop = buf_iss_head_meta.desc_eop;`` -> ``iss_bt_push.desc_eop =
       !buf_iss_head_meta.desc_eop;``
     - killed by s2mm_short_pkt (seed 1): a test check (RESULT: FAIL)
   * - wbt-head-end-lost
     - ``wr/ut_wr_btrack.sv:234``
     - C
     - ``hd_end_d = hd_end_q[c];`` -> ``hd_end_d = 1'b0;``
     - killed by s2mm_multi_desc (seed 1): an assertion of ut_wr_btrack_chk.sv
   * - regs-hit-always
     - ``regs/ut_reg_bank.sv:153``
     - D
     - ``acc_hit_s1 <= dec_hit;`` -> ``acc_hit_s1 <= 1'b1;``
     - killed by regs_access (seed 1): assertion ``a_chan_onehot`` (ut_reg_bank_chk.sv):
       channel select not one-hot
   * - regs-ring-base-swap
     - ``regs/ut_reg_chan.sv:301``
     - D
     - ``assign regs_all_cfg.ring_base = ADDR_W'({rw_q[RW_RING_HI], rw_q[RW_RING_LO]});`` ->
       ``assign regs_all_cfg.ring_base = ADDR_W'({rw_q[RW_RING_LO], rw_q[RW_RING_HI]});``
     - killed by mm2s_smoke (seed 1): a test check (RESULT: FAIL)
   * - wbt-fast-rsp-any
     - ``wr/ut_wr_btrack.sv:113``
     - C
     - ``fast_rsp = fast && hd_end_q[b_chan];`` -> ``fast_rsp = fast;``
     - killed by s2mm_multi_desc (seed 1): an assertion of ut_wr_btrack_chk.sv
   * - store-write-all-chan
     - ``fetch/ut_desc_fetch_store.sv:127``
     - C
     - ``wr_c = store_wr && (cmp_chan == CH_W'(c));`` -> ``wr_c = store_wr;``
     - killed by mm2s_all_channels (seed 1): an assertion of ut_desc_fetch_chk.sv
   * - cpl-user-tag-zero
     - ``cpl/ut_cpl_chan.sv:124``
     - D
     - ``push_entry.user_tag = seq_cpl_xfer.user_tag;`` -> ``push_entry.user_tag = '0;``
     - killed by mm2s_smoke (seed 1): a test check (RESULT: FAIL)
   * - lbuf-cp-pop-chan-eg
     - ``lbuf/ut_lbuf.sv:108``
     - D
     - ``cons_pop_chan[CONS_CP] = cp_lbuf_pop_chan;`` -> ``cons_pop_chan[CONS_CP] =
       pack_lbuf_pop_chan;``
     - killed by mm2mm_aligned (seed 1): an assertion of ut_lbuf_slots_chk.sv
   * - wbt-null-slot-counted
     - ``wr/ut_wr_btrack.sv:222``
     - C
     - ``dadd = add && !iss_bt_push.null_slot;`` -> ``dadd = add;``
     - killed by cov_s2mm_ends (seed 1): an assertion of ut_wr_btrack_chk.sv
   * - pool-eg-lend-ignored
     - ``lbuf/ut_lbuf_pool.sv:80``
     - C
     - ``(mark_bulk[alloc_chan] && (free_eg_q != '0)) || !lend_ok_q;`` ->
       ``(mark_bulk[alloc_chan] && (free_eg_q != '0));``
     - survived all 175 runs of link_bringup (tb_top, tb_lbuf); **proved equivalent** in
       link-bringup by a miter in the pool proof (Survivors)
   * - apb-state-frozen
     - ``regs/ut_apb_front.sv:83``
     - C
     - ``apb_state_q <= apb_state_d;`` -> ``apb_state_q <= APB_IDLE;``
     - killed by mm2s_smoke (seed 1): an assertion of ut_apb_front_chk.sv
   * - pool-lat-reserve-ge
     - ``lbuf/ut_lbuf_pool.sv:77``
     - C
     - ``((int'(free_lat_q) > HEAD_RESERVE) || (!alloc_copy && mark_lat[alloc_chan]) ||`` ->
       ``((int'(free_lat_q) >= HEAD_RESERVE) || (!alloc_copy && mark_lat[alloc_chan]) ||``
     - killed by lat_class_lb (seed 1): an assertion of ut_lbuf_pool_chk.sv
   * - walk-disc-drain-hit
     - ``fetch/ut_desc_fetch_walk.sv:236``
     - C
     - ``disc_d = res_q[c] - OCC_W'(cmp_hit);`` -> ``disc_d = res_q[c];``
     - survived all 170 runs of link_bringup (tb_top) and drain_fetch_race, the test written
       for it; **proved equivalent** in link-bringup by a miter (Survivors)
   * - wbt-slow-next-b
     - ``wr/ut_wr_btrack.sv:193``
     - C
     - ``assign s_rnext = rnext_q[s_idx];`` -> ``assign s_rnext = rnext_q[b_idx];``
     - killed by cov_btrack (seed 1): an assertion of ut_wr_btrack_chk.sv
   * - regs-ring-size-plus1
     - ``regs/ut_reg_chan.sv:302``
     - D
     - ``assign regs_all_cfg.ring_size_log2 = rw_q[RW_RING_SIZE][RING_LOG_W-1:0];`` -> ``assign
       regs_all_cfg.ring_size_log2 = rw_q[RW_RING_SIZE][RING_LOG_W-1:0] + 1'b1;``
     - killed by mm2s_ring_wrap (seed 1): the cycle watchdog
   * - wbt-rsp-zero
     - ``wr/ut_wr_btrack.sv:184``
     - D
     - ``assign wr_cpl_rsp = rsp_q;`` -> ``assign wr_cpl_rsp = '0;``
     - killed by s2mm_aligned (seed 1): assertion ``a_rsp_per_end`` (ut_wr_btrack_chk.sv):
       ut_wr_btrack: response without a descriptor end
   * - regs-chain-mask-inv
     - ``regs/ut_reg_bank.sv:208``
     - D
     - ``assign wr_chain = (chain_timeout_q & ~acc_byte_mask_s1[TIMER_W-1:0]) |`` -> ``assign
       wr_chain = (chain_timeout_q & acc_byte_mask_s1[TIMER_W-1:0]) |``
     - killed by chain_timeout (seed 1): a test check (RESULT: FAIL)
   * - cpl-ram-irq-inverted
     - ``cpl/ut_cpl.sv:159``
     - D
     - ``ram_wr_data.irq = seq_cpl_xfer.irq;`` -> ``ram_wr_data.irq = !seq_cpl_xfer.irq;``
     - killed by irq_coalesce (seed 1): a test check (RESULT: FAIL)
   * - cpl-egr-hit-in-drain
     - ``cpl/ut_cpl_chan.sv:118``
     - C
     - ``assign egr_hit = egr_cpl_rsp_valid && (egr_cpl_rsp.chan == CH_ID) && !drain;`` ->
       ``assign egr_hit = egr_cpl_rsp_valid && (egr_cpl_rsp.chan == CH_ID);``
     - survived all 170 runs of link_bringup (tb_top); **waived**: argued equivalent, not
       proved (Survivors)
   * - regs-batch-to-mask-low
     - ``regs/ut_reg_bank.sv:213``
     - D
     - ``acc_byte_mask_s1[BATCH_TIMEOUT_LSB +: TIMER_W]);`` ->
       ``acc_byte_mask_s1[TIMER_W-1:0]);``
     - killed by regs_strobe (seed 1): a test check (RESULT: FAIL)
   * - lbuf-eg-rdata-valid-cp
     - ``lbuf/ut_lbuf.sv:113``
     - C
     - ``assign lbuf_pack_rdata_valid = cons_rdata_valid[CONS_EG];`` -> ``assign
       lbuf_pack_rdata_valid = cons_rdata_valid[CONS_CP];``
     - killed by mm2s_smoke (seed 1): an assertion of ut_pack_chk.sv
   * - store-break-desc-zero
     - ``fetch/ut_desc_fetch_store.sv:64``
     - D
     - ``r = d;`` -> ``r = '0;``
     - killed by mm2s_smoke (seed 1): an assertion of ut_xfer_seq_chk.sv
   * - cpl-busy-no-coal
     - ``cpl/ut_cpl.sv:287``
     - C
     - ``assign cpl_ctl_busy = chan_busy | wrt_busy | coal_busy;`` -> ``assign cpl_ctl_busy =
       chan_busy | wrt_busy;``
     - killed by stop_cpl_writes (seed 1), the test written for this line: ``RESULT: FAIL``
       stop_cpl_writes: STOPPED read while a completion write waits for its B (19 errors); the
       other tests were not run against it
   * - regs-stall-reads-own
     - ``regs/ut_reg_chan.sv:517``
     - D
     - ``page_word[W_CNT_STALL] = cnt_chain_stall_q;`` -> ``page_word[W_CNT_STALL] =
       cnt_own_miss_q;``
     - killed by regs_counters_apart (seed 1), the test written for it: ``RESULT: FAIL``
       CNT_CHAIN_STALL after the chain stall reads 0x00000000, expected 0x00000001 (4
       errors); it had survived all 170 runs of link_bringup (tb_top)
   * - regs-word-slice-short
     - ``regs/ut_reg_bank.sv:123``
     - D
     - ``assign dec_word = cdc_bank_addr[PAGE_LSB-1:2];`` -> ``assign dec_word =
       cdc_bank_addr[PAGE_LSB-2:2];``
     - killed by regs_page_alias (seed 1), the test written for it: ``RESULT: FAIL`` apb:
       read of 0x0080 gave PSLVERR=0, expected 1 (20 errors); it had survived all 170 runs of
       link_bringup (tb_top)
   * - pool-eg-reserve-ge
     - ``lbuf/ut_lbuf_pool.sv:79``
     - C
     - ``a_eg_take = (int'(free_eg_q) > HEAD_RESERVE) ||`` -> ``a_eg_take = (int'(free_eg_q) >=
       HEAD_RESERVE) ||``
     - killed by mm2s_random (seed 1): an assertion of ut_lbuf_pool_chk.sv
   * - wbt-outst-no-dec
     - ``wr/ut_wr_btrack.sv:174``
     - C
     - ``outst_q <= outst_q + BOUT_W'(push_data) - BOUT_W'(b_fire);`` -> ``outst_q <= outst_q +
       BOUT_W'(push_data);``
     - killed by s2mm_aligned (seed 1): an assertion of ut_wr_btrack_chk.sv
   * - regs-hit-unaligned
     - ``regs/ut_reg_bank.sv:127``
     - D
     - ``assign dec_hit = (cdc_bank_addr[1:0] == 2'b00) &&`` -> ``assign dec_hit = (1'b1) &&``
     - killed by regs_access (seed 1): a test check (RESULT: FAIL)
   * - pkt-skip-no-drain
     - ``lbuf/ut_lbuf_pkt.sv:281``
     - C
     - ``chan_skip[c][o] = chan_drain[c] || (dead_q[c][o] != '0);`` -> ``chan_skip[c][o] =
       (dead_q[c][o] != '0);``
     - killed by mm2s_drain (seed 1): an assertion of ut_lbuf_pkt_chk.sv
   * - store-byp-chan-late
     - ``fetch/ut_desc_fetch_store.sv:84``
     - D
     - ``assign byp_chan = asm_store_cmp_d.chan;`` -> ``assign byp_chan =
       asm_store_cmp_q.chan;``
     - killed by mm2s_all_channels (seed 1): an assertion of ut_desc_fetch_chk.sv

Survivors
---------

Five mutants survived every counted run of link-bringup at first (``tb_top``, and ``tb_lbuf``
for the landing-buffer line). Each was then read against the specification: two got a new
register test that kills them; one got a new drain test, which it survives, and was then
proved equivalent in the product; one more was proved equivalent in the product; one is
waived as equivalent by argument (one of the two waivers allowed). The new tests are in
``dv/tests/tests_signoff.list``; each was written from the specification, not from the
mutant, and passes on the product in both configurations.

* **regs-stall-reads-own** (datapath, ``regs/ut_reg_chan.sv``): CNT_CHAIN_STALL reads the
  ownership-miss counter. No test read the two counters with different values (in chain_timeout
  both are 1). New test ``regs_counters_apart`` (Registers, "Channel page", Counters): a chain's
  SOP descriptor alone is published and counted in the doorbell, so it is broken by the
  partial-chain timeout without any unpublished descriptor being fetched: CNT_CHAIN_STALL must
  read 1 and CNT_OWN_MISS 0; then one descriptor with the wrong phase and three doorbells of the
  same count: CNT_OWN_MISS must equal the descriptor reads of the channel on the descriptor port
  (3 in link-bringup) while CNT_CHAIN_STALL stays 1. Killed (table).
* **regs-word-slice-short** (datapath, ``regs/ut_reg_bank.sv``): the word decode of a page drops
  its top bit, so the upper half of a page (offsets 0x80 to 0xFC, all unmapped) aliases the
  lower half. regs_access checks unmapped offsets, but none whose lower-half twin is a register.
  New test ``regs_page_alias`` (Registers, "Access rules": PSLVERR, read data 0, no effect): for
  every register of the global page and of each channel page of the configuration, with the RW
  registers set to values other than 0, the offset 0x80 above it is read and written; PSLVERR,
  0, and the register keeps its value. Killed (table).
* **walk-disc-drain-hit** (control, ``fetch/ut_desc_fetch_walk.sv``): in a cycle of a drain (or
  a ring reset) with a descriptor of the channel completing, the walker's count of descriptors
  to discard is set to the reservations without that completion, one too many. New test
  ``drain_fetch_race`` (Descriptor fetcher, "Drain, halt, abort"): four one-burst descriptors,
  the descriptor port answering after 40 cycles, and DRAIN written 0 to 95 cycles after the
  doorbell in 96 rounds, so that fetches of the channel complete in drain cycles (the bench
  counts the rounds in which the last beat of a descriptor read of the channel is followed by a
  cycle with the drain command high, and requires one: 96 of 96 in link-bringup, 21 of 96 in
  chiplet-io); each round must stop with nothing outstanding and no packet open, and after an
  abort the next round's descriptors are fetched and sent; at the end a drain with nothing in
  flight and a start without an abort, and six descriptors complete. It passes on the mutant
  (``--first-only``), and the reading shows why: in every cycle of a drain the count is set
  again from the reservations, so the fault's excess lasts one cycle and only while the drain is
  high, when the assembler discards every descriptor of the channel anyway (the drain is part of
  its discard condition); the drain falls only after the channel controller has seen the
  channel's busy vector, which includes the reservations, clear for two cycles, by which time
  the count is 0 with or without the fault. **Proved equivalent** in link-bringup
  (``dv/mutants/eqy/walk-disc-drain-hit/``, ``make mutants-eqv``): the miter gives the product's
  ring walkers and the mutant's copy the same free inputs under two assumptions, the
  controller's idle rule (Channel controller, "States and transitions", Idle; Descriptor
  fetcher, "Busy vector": a drain falls, or the ring reset comes, only after two cycles without
  a reservation of the channel) and the assembler's (a completion names a channel with a
  reservation), and asserts that the AR, the counts, the grants and the events are equal (the AR
  and the error event only while valid, as they are datapath registers without reset, and the
  grant's channel only with a grant; a first version of the miter that compared them in every
  cycle failed, and its trace was not examined) and the discard condition as the assembler reads
  it (discard flag, drain or ring reset): ``abc pdr`` PASS (474 s and, in the final run, 462 s).
  The control (the harness folder's fault: after a rollback one more descriptor counted for
  discarding) gives a counterexample (``a_eqv_discard`` at step 5, 24 s).
* **cpl-egr-hit-in-drain** (control, ``cpl/ut_cpl_chan.sv``): an egress response of a draining
  channel is taken by its completion queue. Waived as equivalent, argued (Completion writer,
  "Drain, halt and abort"; Channel controller, "States and transitions", Idle): the response
  changes only the channel's response queue, its registered complete count and batch timer, and
  only in the cycles in which the record writer is still taking a burst of the channel that
  began before the drain (outside them the flush clears the queue in the same cycle). The
  records of that burst already had their responses queued (the burst was started on the
  registered complete count), so the head record is formed from the queue as without the fault;
  the request is off while the drain is high and the writer reads the batch size only when it
  starts a burst; the busy vector does not change, because such a response pairs with entries
  still in the queue (no entry is pushed or popped out of order during a drain). In the first
  drain cycle after the burst the flush clears all of it, and the drain falls only after the
  channel controller has seen the channel's busy vector clear for two cycles. No test can tell
  it. A miter was tried and is not kept: ``ut_cpl`` with free inputs under the controller's
  idle rule, the sequencer's room rule and a response rule (a response ends no more entries
  than wait for one), the mutant's copy bound beside each channel queue. ``abc pdr`` gave a
  counterexample after 1,250 s on the head-record comparison, and a bounded run (``smtbmc``,
  depth 11) one at step 7 in which no drain is ever high, where the two copies compute the same
  logic: the harness, not the fault, differs there (most likely a datapath register without
  reset compared, or a connection of the bound copy); it was not resolved, so this mutant
  stays waived, not proved.
* **pool-eg-lend-ignored** (control, ``lbuf/ut_lbuf_pool.sv``): an egress burst without the bulk
  head mark that finds only the egress pool's last slots is charged to the egress pool when no
  copy slot may be lent; the mutant charges it to the lent slots. **Proved equivalent** in
  link-bringup (``dv/mutants/eqy/pool-eg-lend-ignored/``, ``make mutants-eqv``): the miter binds
  the mutant's copy of ``ut_lbuf_pool`` beside the product's inside the landing-slot pool proof
  of :doc:`formal`, where the product's scheduler grants on the product pool's status, and
  asserts that the copy charges every allocation to the same pool and holds the same counts and
  status in every cycle: ``abc pdr`` PASS (433 s and, in the final run, 788 s). The control
  (the fault of pool-eg-reserve-ge, which the suite kills, in the copy instead) gives a
  counterexample (first run: ``a_eqv_held`` and ``a_eqv_status`` at step 58; final run:
  ``a_eqv_charge`` at step 29). The proof holds under that harness's
  assumptions (Landing buffer, "Landing-slot pools": a head mark does not change between a
  grant's decision and its allocation, and no two grants are made while the latency order looks
  empty), which are argued there, not proved; chiplet-io was not run (its pool proof did not
  finish in 25 minutes).

One line was read for a gap before its run, and a test was written for it:

**cpl-busy-no-coal** (control). The completion writer's per-channel busy vector to
the channel controller leaves out the B tracking and MSI part (``coal_busy``: record and MSI
writes without their B, an MSI requested and not yet taken), so STOPPED can rise while the
channel's record or MSI writes still wait for their write responses on the descriptor port;
the specification says STOPPED rises only when nothing is outstanding. The descriptor port
answers writes within a few cycles in the other tests. Test written for it:
``stop_cpl_writes`` (write responses of the descriptor port 400 cycles after the last W beat;
one IRQ-flagged descriptor with MSI on and a coalescing count of 1; the channel halted as soon
as its record write is on the port; STATUS read again and again while a write waits for its
B, where STOPPED must read 0; then STOPPED, one MSI write and the model's record). It is the
mutant's first test in the list and kills it (table); whether an older test would also kill
it was not run (the script stops at the first kill), so the gap is argued, not shown.

Waivers: one used (at most two are allowed), cpl-egr-hit-in-drain, with its reason in the
list. Equivalence proofs: walk-disc-drain-hit and pool-eg-lend-ignored, both in link-bringup.

The 27 entries not run at the draw were run afterwards with ``python3 scripts/mutants.py
--only <ids> --builds 2`` and ``--builds 3`` (two processes, each with its own reference
build) on the ``rtl/`` and ``dv/`` of revision ``ebfd15c``, where each drawn old text still
occurs exactly once: 22 killed, 5 survived (above), in about 35 minutes.

What was run and what was not
-----------------------------

* Run: the candidates and the draw above (revision 7a36fd9), and the reference copy's build of
  ``tb_top`` in link-bringup (the script's first step). The builds of the mutants that were
  started (wbt-desc-eop-inverted, wbt-rsp-zero, cpl-busy-no-coal, cpl-egr-hit-in-drain,
  walk-disc-drain-hit) were stopped before they finished (on the loaded machine each would have
  taken 30 to 80 minutes), so that the reference build with the new test could finish; none of
  them ran a test. Then, with the new test in the copies, ``scripts/mutants.py --only`` for
  cpl-busy-no-coal (killed by stop_cpl_writes, the table gives the message) and for
  wbt-rsp-zero (killed by s2mm_aligned) and regs-hit-always (killed by regs_access). The new
  test ``stop_cpl_writes`` on the reference copy in link-bringup, seed 1: ``RESULT: PASS`` (two
  writes on the descriptor port, the record and the MSI, each answered 400 cycles after its W
  beat); chiplet-io was not run, so the test is listed for link-bringup only.
* The other 27 mutants: run later, as said under Survivors. ``make mutants`` has not been timed
  as one command;
  with one build of ``tb_top`` per mutant it cannot finish in the 10 minutes CI aims at on 8
  cores: the build compiles about 405 files, of which about 390 are the bench's classes, and
  every one of them includes the model's main header, which most faults change (it holds the
  design's signals), so the reuse of the reference's objects saves nothing there (measured: the
  build of cpl-busy-no-coal compiled 377 files, about 8 minutes once the machine's load had
  fallen). It does save a rebuild of the reference from equal sources (measured: one link step
  only).
* The script leaves out the runs listed in ``dv/known_issues.list`` (they fail on the
  reference copy); each mutant runs in link-bringup only, on the seed of its list line.
* The survivors, on the ``rtl/`` of revision ``4498bdb`` (each drawn old text still occurs
  once): ``python3 scripts/mutants.py --only
  regs-stall-reads-own,regs-word-slice-short,walk-disc-drain-hit --builds 1 --sims 2
  --ref-jobs 2 --first-only`` with the three new tests in the list (each mutant's first test,
  which the reference copy passes): regs-stall-reads-own killed by regs_counters_apart,
  regs-word-slice-short killed by regs_page_alias, walk-disc-drain-hit survives
  drain_fetch_race (table); about 45 minutes on the loaded machine (three bench builds one
  after the other). The new tests on the product, link-bringup, seed 1, from a build of the
  committed files: regs_page_alias, regs_counters_apart (3 fetches of the
  unpublished descriptor) and drain_fetch_race (96 of 96 rounds with a fetch completing in a
  drain cycle) PASS; the reference copy of the run above passed them too.
  The same three in chiplet-io, seed 1: PASS (drain_fetch_race: 21 of 96 rounds with a fetch
  completing in a drain cycle; regs_counters_apart: 3 fetches).
* ``python3 scripts/mutants_eqv.py`` (``make mutants-eqv``), the final run of both harnesses
  with their controls, link-bringup: pool-eg-lend-ignored proof PASS (788 s), control told
  apart (381 s); walk-disc-drain-hit proof PASS (462 s), control told apart (24 s); "all
  proved". Earlier runs of the same harnesses: the pool proof alone (PASS, 433 s) and its control
  (FAIL as required, 424 s); the walker proof without its control (PASS, 474 s), after a first
  version that compared the AR at all times failed. The tried ``ut_cpl`` miter: see Survivors.
* eqy on pool-eg-lend-ignored, as a first try: the landing-slot pool proof's harness with the
  product's ``ut_lbuf_pool`` as gold and the mutant's as gate (link-bringup, default
  partitioning, strategy ``sby`` with ``abc pdr``), stopped after 10 minutes: 450 partitions
  proved, the partition of the changed condition (``a_eg_take``) not equivalent, the rest
  not run. Its configuration is not kept.
* Not run: the suite's other tests against the three mutants of this round (the script
  stopped at the kill, or ran the first test only); chiplet-io for any mutant or proof; a
  proof of cpl-egr-hit-in-drain
  (the tried miter failed on a difference of its harness; waived).
