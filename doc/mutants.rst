Mutation testing of the RTL
===========================

Purpose
-------

This page shows how many one-line faults in the RTL the test suite finds, on lines that were
drawn at random rather than chosen. Every mutant below is a **deliberate test bug**: it is
applied by ``scripts/mutants.py`` to a **copy** of ``rtl/`` and ``dv/`` under
``build/mutants/<id>/``, never to the repository itself, and it is not a switch, parameter or
define of the product. The faults of :doc:`dv_faults` were chosen by hand; none of them is
reused here. The table of the earlier revision is not kept: the whole table was drawn anew on
the current RTL, with the write engine (``wr``) among the units.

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
``ut_lbuf_pool.sv``, ``ut_lbuf_pkt.sv``), which a pending change to the copy order may touch;
their old texts are whole statements that occur once in their files.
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

Results
-------

The table is the list of revision 7a36fd9 (the draw). Kind: C control, D datapath. File and
line are those of the draw; whitespace of the old and new text is shown condensed. Every
entry has been run, in link-bringup (see "What was run and what was not"): 30 of 30, **25
killed, 5 survived**, 0 equivalent, 0 waived, 0 invalid. ``make mutants`` therefore exits 1
(a survivor without a proof or a waiver); it is not part of CI.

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
     - **survived**: passed all 175 runs of link_bringup (tb_top, tb_lbuf)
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
     - **survived**: passed all 170 runs of link_bringup (tb_top)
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
     - **survived**: passed all 170 runs of link_bringup (tb_top)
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
     - **survived**: passed all 170 runs of link_bringup (tb_top)
   * - regs-word-slice-short
     - ``regs/ut_reg_bank.sv:123``
     - D
     - ``assign dec_word = cdc_bank_addr[PAGE_LSB-1:2];`` -> ``assign dec_word =
       cdc_bank_addr[PAGE_LSB-2:2];``
     - **survived**: passed all 170 runs of link_bringup (tb_top)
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

Five mutants survived every counted run of link-bringup (``tb_top``, and ``tb_lbuf`` for the
landing-buffer line). None has a new test, an equivalence proof or a waiver yet; each is a
gap of the suite until one of them is made (README, known issues):

* **walk-disc-drain-hit** (control, ``fetch/ut_desc_fetch_walk.sv``): the walker's count of
  reserved prefetch entries to discard no longer falls when a fetch of a draining channel
  completes in the same cycle; no test tells the difference.
* **cpl-egr-hit-in-drain** (control, ``cpl/ut_cpl_chan.sv``): an egress response of a
  draining channel is taken by its completion queue. The flush of a drain clears the queue
  in every cycle in which the completion writer is not collecting the channel, and no record
  is requested while the drain lasts; that the fault is equivalent is argued, not proved.
* **regs-stall-reads-own** (datapath, ``regs/ut_reg_chan.sv``): CNT_CHAIN_STALL reads the
  ownership-miss counter. No link-bringup test reads the two counters with different values.
* **regs-word-slice-short** (datapath, ``regs/ut_reg_bank.sv``): the word decode of a page
  drops its top bit, so the upper half of a page aliases the lower half; no link-bringup test
  tells a register of the upper half from its alias.
* **pool-eg-lend-ignored** (control, ``lbuf/ut_lbuf_pool.sv``): an egress burst without the
  bulk head mark that finds only the egress pool's last slots is charged to the egress pool
  when no copy slot may be lent. The scheduler grants such a burst only on a lendable copy
  slot, so the fault may be unreachable from the product's scheduler (the ``ut_lbuf_pool``
  proof, which drives the pool from the scheduler, is not run on mutants); not proved.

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

Waivers: none used (at most two are allowed). No equivalence proof was made; no harness is
under ``dv/mutants/equiv/``.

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
* The runs of ``dv/known_issues.list`` fail on the reference copy and are left out by the
  script; each mutant runs in link-bringup only, on the seed of its list line.
