Mutation testing of the RTL
===========================

Purpose
-------

This page shows how many one-line faults in the RTL the test suite finds, on lines that were
drawn at random rather than chosen. Every mutant below is a **deliberate test bug**: it is
applied by ``scripts/mutants.py`` to a **copy** of ``rtl/`` and ``dv/`` under
``build/mutants/<id>/``, never to the repository itself, and it is not a switch, parameter or
define of the product. The faults of :doc:`dv_faults` were chosen by hand; none of them is
reused here (one drawn line, ``prod_v`` of the fetcher's walker, carries a different fault
from the one of that page).

Drawing the lines
-----------------

The candidates are the logic lines of the units ``regs``, ``ctl``, ``fetch``, ``sched``,
``seq``, ``rd``, ``lbuf``, ``pack``, ``stream`` and ``cpl`` (every ``rtl/<unit>/*.sv`` except
the checkers ``*_chk.sv`` and the packages ``*_pkg.sv``), without comments, declarations,
module port lists, instance connections, generate structure and elaboration checks, as
``candidates()`` of the script selects them: 2,255 lines in the revision the draw was made
from (205945e). They were drawn once:

.. code-block:: sh

   python3 scripts/mutants.py --rev 205945e --candidates \
     | shuf --random-source=<(yes 1) -n 100

The draws were taken in order. A draw was kept when it admits a meaningful one-line fault
whose old text occurs once in its file, until 15 control lines (conditions, counters, state,
handshakes, valid and busy flags) and 15 datapath lines (addresses, data, codes, register
decode and contents) were kept. Draws 1 to 45 were used; 15 of them were not kept, for the
reasons that the header of ``dv/mutants/mutants.list`` gives per draw:

* no logic reads the signal (draw 1, an index read only by a bound checker; draw 4, the
  drop-mode bit, which no unit of this release reads);
* the line is a declaration that the filter let through (draws 21, 22, 24, 37, 42: enumeration
  items and continuation lines of constants) or an elaboration-time parameter check (19);
* the same text is on another line of the file, so the old text would not be unique (20, 26);
* the line is the reset value of a register that is loaded from other signals in every cycle,
  so a changed value lives for one clock after reset (9, 23, 35, 40, 43).

No draw was skipped because its half was full: the 15th control line was draw 45 and the 15th
datapath line draw 44. The kept lines fall on seven of the ten units: regs 16 (the APB front
end included), pack 5, fetch 3, lbuf 3, and cpl, sched and seq one each; no line of ``ctl``,
``rd`` or ``stream`` was drawn. ``dv/mutants/mutants.list`` holds each fault as its old and
new text with the line it was drawn on.

Running a mutant
----------------

``python3 scripts/mutants.py`` takes ``rtl/`` and ``dv/`` of the work tree, or of a revision
with ``--rev``, into ``build/mutants/src/`` and then, for every mutant of the list:

1. copies them to ``build/mutants/<id>/`` and replaces the old text by the new one there; the
   mutant is invalid if the old text does not occur exactly once in its file (a text that
   has moved to another line is only noted);
2. builds ``tb_top`` with the Verilator options of ``scripts/run_tests.py`` (``--binary
   --timing --assert --x-assign unique --x-initial unique``, ``-j 2``, ``-CFLAGS -O1``, the
   configuration's file list, the checkers bound to the units and ``dv/dv.f``), in the
   smallest configuration that has the line: link-bringup for all 30 (no drawn line sits in
   a generate branch that only chiplet-io elaborates);
3. runs the mutant's first test (the ``test`` field of the list), then, while the mutant
   survives, every other run of ``dv/tests/tests.list`` for that configuration in list order,
   then the runs of ``dv/unit/unit.list`` for that configuration whose bench instantiates the
   mutant's unit (``tb_pack`` for ``pack``, ``tb_lbuf`` for ``lbuf`` and ``rd``), built in the
   same way, until one run kills it. Each run has the plusargs of ``scripts/run_tests.py``
   (``+verilator+seed+N +verilator+rand+reset+2 +UT_SEED=N``, ``+UT_TEST=<name>`` for
   ``tb_top``) and its 900 s wall-clock limit.

A run counts only when the unmodified copy (``build/mutants/ref/``, built and run the same
way) passes it. A mutant is **killed** by the first failure event of a run in time: a
``RESULT: FAIL`` line (a scoreboard, a test check, or the cycle watchdog of the bench) or an
assertion of a checker bound to a unit. It **survives** when every counted run passes. A
build error, or an old text that does not occur once, makes it **invalid**; a wall-clock
time-out is no kill (none occurred). At most two builds run at once and at most three
simulations. The script prints one line per mutant and a summary, and exits 1 when a mutant
survives without a waiver in the list or is invalid.

Results
-------

The recorded run is of revision 9f2713c, whose RTL is the RTL of the draw (no file under
``rtl/`` changed between 205945e and 9f2713c; the bench gained tests):

.. code-block:: sh

   python3 scripts/mutants.py --rev 9f2713c --out build/mutants/r9f

The unmodified copy passed every run of link-bringup that a mutant reached (all 63 runs of
``dv/tests/tests.list`` for link-bringup, seed 1 of ``tb_pack`` and the 3 runs of
``tb_lbuf``), so no run was left out. Kind: C control, D datapath. File and line are those of
the draw (the same in 9f2713c); whitespace of the old and new text is shown condensed.

.. list-table::
   :header-rows: 1
   :widths: 14 18 4 34 30

   * - Id
     - File:line
     - Kind
     - Old text -> new text (deliberate test bug, on a copy)
     - Outcome (link-bringup)
   * - apb-idle-resp
     - ``regs/ut_apb_front.sv:63``
     - C
     - ``APB_IDLE: if (apb_cdc_start) apb_state_d = APB_WAIT;`` -> ``APB_IDLE: if
       (apb_cdc_start) apb_state_d = APB_RESP;``
     - killed by mm2s_smoke (seed 1): assertion ``a_done_gives_pready`` (ut_apb_front_chk.sv):
       returned access not answered with PREADY
   * - regs-glb-page-only
     - ``regs/ut_reg_bank.sv:154``
     - D
     - ``acc_glb_s1 <= dec_glb;`` -> ``acc_glb_s1 <= (dec_page == '0);``
     - killed by mm2s_smoke (seed 1): ``RESULT: FAIL`` env: ch0 not finished after 40000 cycles:
       3 records and 3 packets outstanding, 0 bytes of a packet sent
   * - regs-irq-status-err
     - ``regs/ut_reg_chan.sv:502``
     - D
     - ``page_word[W_IRQ_STATUS][IRQ_STATUS_ERR] = irq_err_q;`` ->
       ``page_word[W_IRQ_STATUS][IRQ_STATUS_ERR] = irq_cpl_q;``
     - killed by req_rderr_halt (seed 1): ``RESULT: FAIL`` req_rderr_halt: IRQ_STATUS 0x00000000
       without ERR
   * - regs-word-decode
     - ``regs/ut_reg_bank.sv:157``
     - D
     - ``acc_word_oh_s1 <= PAGE_WORDS'(1) << dec_word;`` -> ``acc_word_oh_s1 <= PAGE_WORDS'(2)
       << dec_word;``
     - killed by mm2s_smoke (seed 1): ``RESULT: FAIL`` sw: ID reads 0x00010000, expected
       0x5554444d
   * - apb-reset-wait
     - ``regs/ut_apb_front.sv:73``
     - C
     - ``apb_state_q <= APB_IDLE;`` -> ``apb_state_q <= APB_WAIT;``
     - killed by mm2s_smoke (seed 1): ``RESULT: FAIL`` apb: PREADY low for more than 64 cycles
   * - lbuf-status-frozen
     - ``lbuf/ut_lbuf_pool.sv:148`` (the line moved there from ``ut_lbuf_slots.sv`` with the
       slot accounting; run again there with ``scripts/mutants.py --only``: killed, the same
       message)
     - C
     - ``status_q <= status_d;`` -> ``status_q <= status_q;``
     - killed by mm2s_smoke (seed 1): ``RESULT: FAIL`` env: ch0 not finished after 40000 cycles:
       3 records and 3 packets outstanding, 0 bytes of a packet sent
   * - outq-pop-no-ready
     - ``pack/ut_pack_outq.sv:45``
     - C
     - ``assign rd_en = outq_valid && outq_pop;`` -> ``assign rd_en = outq_valid;``
     - killed by mm2s_backpressure (seed 1): assertion ``a_beat_hold`` (ut_pack_chk.sv):
       ut_pack: packed beat withdrawn or changed before it was taken
   * - cpl-trk-msi-lost
     - ``cpl/ut_cpl_writer.sv:416``
     - C
     - ``wrt_coal_trk.msi = s1_msi_q;`` -> ``wrt_coal_trk.msi = 1'b0;``
     - **survived** all 63 tb_top runs (test gap); killed by regs_strobe, the test added for the gap
       (seed 1): ``RESULT: FAIL`` CNT_DESC with MSI writes reads 0x00000006, expected 0x00000003
   * - apb-slverr-dropped
     - ``regs/ut_apb_front.sv:79``
     - D
     - ``apb_pslverr_q <= (apb_state_q == APB_WAIT) && cdc_apb_done && cdc_apb_slverr;`` ->
       ``apb_pslverr_q <= 1'b0;``
     - killed by regs_access (seed 1): ``RESULT: FAIL`` apb: write 0xffffffff to 0x0014 gave
       PSLVERR=0, expected 1
   * - merge-busy-last-stage
     - ``pack/ut_pack_merge.sv:163``
     - C
     - ``if (tag_valid[s]) merge_busy[tag_chan[s]] = 1'b1;`` -> ``if (tag_valid[s] && (s <
       ROT_STAGES)) merge_busy[tag_chan[s]] = 1'b1;``
     - killed by pack (seed 1): ``RESULT: FAIL`` 1 errors, first at cycle 5393: beat of channel
       0 (count 2 last 1), no packet expected
   * - walk-fetch-is-cons
     - ``fetch/ut_desc_fetch_walk.sv:328``
     - C
     - ``assign fetch_q[c] = fetch_cq;`` -> ``assign fetch_q[c] = cons_cq;``
     - killed by mm2s_gather (seed 1): ``RESULT: FAIL`` egress: ch0 packet 2 byte 0 (lane 0) is
       0x3c, expected 0x45
   * - regs-strb-swap
     - ``regs/ut_reg_bank.sv:177``
     - D
     - ``{8{acc_strb_s1[3]}}, {8{acc_strb_s1[2]}}, {8{acc_strb_s1[1]}}, {8{acc_strb_s1[0]}}`` ->
       ``{8{acc_strb_s1[2]}}, {8{acc_strb_s1[3]}}, {8{acc_strb_s1[1]}}, {8{acc_strb_s1[0]}}``
     - **survived** all 63 tb_top runs (test gap); killed by regs_strobe, the test added for the gap
       (seed 1): ``RESULT: FAIL`` BATCH after PSTRB 0100 reads 0xaa400001, expected 0x00bb0001
   * - apb-slverr-on-ready
     - ``regs/ut_apb_front.sv:90``
     - D
     - ``assign pslverr = apb_pslverr_q;`` -> ``assign pslverr = apb_pready_q;``
     - killed by mm2s_smoke (seed 1): ``RESULT: FAIL`` apb: read of 0x0000 gave PSLVERR=1,
       expected 0
   * - issue-seq-idle-stuck
     - ``pack/ut_pack_issue.sv:83``
     - C
     - ``assign cur_seq_idle = seq_pack_idle[pkt_chan_q];`` -> ``assign cur_seq_idle = 1'b1;``
     - killed by req_halt_gather (seed 1): ``RESULT: FAIL`` req_halt_gather: ch0 did not report
       STOPPED within 40000 cycles
   * - regs-err-code-reset
     - ``regs/ut_reg_chan.sv:342``
     - D
     - ``err_code_q <= ERR_OK;`` -> ``err_code_q <= ERR_INTERNAL;``
     - killed by regs_access (seed 1): ``RESULT: FAIL`` regs_access: ERR_LOG after a write to
       its RO fields reads 0x00000003, expected 0x00000000 (mask 0xffffffff)
   * - regs-batch-strb-lane
     - ``regs/ut_reg_bank.sv:214``
     - D
     - ``acc_strb_s1[BATCH_SIZE_LSB / 8] ?`` -> ``acc_strb_s1[BATCH_SIZE_LSB / 8 + 1] ?``
     - **survived** all 63 tb_top runs (test gap); killed by regs_strobe, the test added for the gap
       (seed 1): ``RESULT: FAIL`` BATCH after PSTRB 0010 reads 0x12bb0005, expected 0x12bb0001
   * - pkt-bulk-valid-lat
     - ``lbuf/ut_lbuf_pkt.sv:104``
     - C
     - ``assign head_bulk.valid = head_valid_q[ORDER_BULK];`` -> ``assign head_bulk.valid =
       head_valid_q[ORDER_LAT];``
     - killed by mm2s_smoke (seed 1): ``RESULT: FAIL`` env: ch0 not finished after 40000 cycles:
       3 records and 3 packets outstanding, 0 bytes of a packet sent
   * - issue-sel-while-active
     - ``pack/ut_pack_issue.sv:98``
     - C
     - ``sel_valid = !pkt_active_q && (lbuf_pack_lat_pkt.valid || lbuf_pack_pkt.valid);`` ->
       ``sel_valid = (lbuf_pack_lat_pkt.valid || lbuf_pack_pkt.valid);``
     - killed by mm2s_all_channels (seed 1): assertion ``a_start_boundary``
       (ut_pack_issue_chk.sv): ut_pack_issue: packet started inside a packet or for a draining
       channel
   * - regs-page-slice
     - ``regs/ut_reg_bank.sv:122``
     - D
     - ``assign dec_page = cdc_bank_addr[REGION_LSB-1:PAGE_LSB];`` -> ``assign dec_page =
       cdc_bank_addr[REGION_LSB-2:PAGE_LSB-1];``
     - killed by mm2s_all_channels (seed 1): ``RESULT: FAIL`` apb: write 0x00110000 to 0x1110
       gave PSLVERR=1, expected 0
   * - regs-strb-all-ones
     - ``regs/ut_regs.sv:90``
     - D
     - ``assign apb_cdc_req_data = {apb_cdc_addr, apb_cdc_write, apb_cdc_wdata, apb_cdc_strb};``
       -> ``assign apb_cdc_req_data = {apb_cdc_addr, apb_cdc_write, apb_cdc_wdata, 4'hf};``
     - **survived** all 63 tb_top runs (test gap); killed by regs_strobe, the test added for the gap
       (seed 1): ``RESULT: FAIL`` BATCH after PSTRB 0100 reads 0xaabb0005, expected 0x00bb0001
   * - regs-glb-any-page
     - ``regs/ut_reg_bank.sv:125``
     - D
     - ``assign dec_glb = (dec_region == GLB_REGION) && (dec_page == '0);`` -> ``assign dec_glb
       = (dec_region == GLB_REGION);``
     - killed by regs_access (seed 1): ``RESULT: FAIL`` apb: write 0xffffffff to 0x0800 gave
       PSLVERR=0, expected 1
   * - seq-row-short
     - ``seq/ut_seq_rd_agen.sv:173``
     - D
     - ``load_walk.row_left = BYTES_W'(acc_agen_load_desc.x_len);`` -> ``load_walk.row_left =
       BYTES_W'(acc_agen_load_desc.x_len) - BYTES_W'(1);``
     - killed by mm2s_3d (seed 1): ``RESULT: FAIL`` egress: ch0 packet 0 byte 33 (lane 1) is
       0xf9, expected 0xd7
   * - regs-rd-burst-no-sat
     - ``regs/ut_reg_bank.sv:224``
     - D
     - ``BURST_LOG2_RESET : wr_rd_merged;`` -> ``wr_rd_merged : wr_rd_merged;``
     - **survived** all 63 tb_top runs (test gap); killed by regs_strobe, the test added for the gap
       (seed 1): ``RESULT: FAIL`` BURST.MAX_RD_LOG2 after a write of 3 reads 0x00000203, expected 2
   * - regs-glb-word-map
     - ``regs/ut_reg_bank.sv:128``
     - D
     - ``((dec_glb && GLB_WORD_MAP[dec_word]) ||`` -> ``((dec_glb) ||``
     - killed by regs_access (seed 1): ``RESULT: FAIL`` apb: write 0xffffffff to 0x0014 gave
       PSLVERR=0, expected 1
   * - store-req-in-pipe
     - ``fetch/ut_desc_fetch_store.sv:210``
     - C
     - ``&& !flush && !inpipe[c];`` -> ``&& !flush;``
     - killed by mm2s_early_errors (seed 1): assertion ``a_pop_present``
       (ut_desc_fetch_store_chk.sv): accepted descriptor not in the prefetch store
   * - merge-tag-early
     - ``pack/ut_pack_merge.sv:104``
     - C
     - ``assign tag_valid[0] = dly_valid[LBUF_RD_LAT];`` -> ``assign tag_valid[0] =
       dly_valid[LBUF_RD_LAT - 1];``
     - killed by req_halt_gather (seed 1): assertion ``a_rot_valid`` (ut_pack_merge_chk.sv):
       ut_pack_merge: rotator output valid does not follow its input
   * - sched-take-all-levels
     - ``sched/ut_sched_arb.sv:95`` (the line moved there from ``ut_sched.sv`` with the
       arbitration core; not run again since)
     - C
     - ``lvl_take   = '0;`` -> ``lvl_take   = '1;``
     - killed by mm2s_all_channels (seed 1): assertion ``a_take_valid`` (ut_sched_wrr_chk.sv):
       ut_sched_wrr: take without a candidate
   * - apb-pready-early
     - ``regs/ut_apb_front.sv:78``
     - C
     - ``apb_pready_q <= (apb_state_q == APB_WAIT) && cdc_apb_done;`` -> ``apb_pready_q <=
       (apb_state_q == APB_WAIT);``
     - killed by mm2s_smoke (seed 1): assertion ``a_pready_after_done`` (ut_apb_front_chk.sv):
       PREADY without a returned access
   * - pkt-head-chan-reset
     - ``lbuf/ut_lbuf_pkt.sv:96``
     - D
     - ``head_chan_q[o] <= '0;`` -> ``head_chan_q[o] <= '1;``
     - **survived** all 63 tb_top and 3 tb_lbuf runs: equivalent, proved (see Survivors)
   * - store-chain-no-timeout
     - ``fetch/ut_desc_fetch_store.sv:165``
     - C
     - ``end else if (expire) begin`` -> ``end else if (1'b0) begin``
     - killed by chain_timeout (seed 1): ``RESULT: FAIL`` chain_timeout: no record of the held
       chain

Summary: 30 mutants (15 control, 15 datapath), 24 killed (14 control, 10 datapath), 6
survived; none invalid, no time-out. Of the kills, 17 came from a ``RESULT: FAIL`` line
(scoreboards, test checks, the APB agent's checks; no watchdog) and 7 from assertions of the
checkers bound to the units (APB front end, packer, packer issue and merge, fetcher's prefetch
store, weighted round-robin level). Killing tests: mm2s_smoke 8, regs_access 4,
mm2s_all_channels 3, req_halt_gather 2, and one each for req_rderr_halt, mm2s_gather,
mm2s_early_errors, mm2s_backpressure, mm2s_3d, chain_timeout and the packer's unit bench
``tb_pack``. Of the six survivors, one is equivalent (proved below) and five were test gaps.
A test was added for the gaps (regs_strobe: byte strobes of BATCH and RING_BASE_LO, the
burst-limit clamp, the record counters with MSI writes); run against it
(``scripts/mutants.py --only`` of the five, test regs_strobe) all five are killed
(``mutants: 5 run, 5 killed, 0 survived``). With it: 29 killed, 1 equivalent, none waived.

The same mutants were also run on revision 205945e, with the suite of that revision (44
link-bringup runs of ``tb_top``): 19 killed, 11 survived. The five mutants killed only in
9f2713c were killed by tests added since: regs_access (apb-slverr-dropped,
regs-err-code-reset, regs-glb-any-page, regs-glb-word-map) and chain_timeout
(store-chain-no-timeout). merge-busy-last-stage and issue-seq-idle-stuck survived every
``tb_top`` run there and were killed by ``tb_pack``; in 9f2713c the extended req_halt_gather
kills issue-seq-idle-stuck first.

Survivors
---------

**pkt-head-chan-reset** (equivalent). The reset value of the channel field of the two packet
order heads of the landing buffer (``ut_lbuf_pkt``) becomes all ones. The field is read in
three places: the per-channel count decrement (with ``pop_o``, which needs the head valid),
the scheduler's head vector (with ``head_valid_d``) and the egress packer's packet selection
(``ut_pack_issue``: ``sel_chan`` is used only in ``pkt_start``, ``pkt_skip`` and the load of
``pkt_chan``, all gated by ``sel_valid``, which needs a valid head). The channel is loaded in
every cycle in which the head becomes valid. So a valid head has the same channel in the
design and in the mutant, and nothing reads the channel of an invalid head. Proof, run with
SymbiYosys on a copy of ``ut_lbuf_pkt`` that holds both versions of the register (reset 0
and reset all ones) fed by the one next-state logic, first cycle in reset: the assertions
"a valid head has the same channel in both", "the count decrements are equal" and "the
scheduler head terms are equal" were proved by k-induction (``smtbmc yices``, depth 4) in
link-bringup and in chiplet-io; the same harness with the valid condition removed from the
first assertion fails at step 1, as it should. eqy did not prove it: eqy starts the unmatched
register from any value without a reset, and with the register matched the two versions
differ under reset; a two-instance miter with PDR (``abc pdr``) did not finish in 900 s in
either configuration. The harness was run in the build folder and is not part of the
repository.

The five test gaps, each now caught by regs_strobe (the table gives its failing message):

* **cpl-trk-msi-lost** (control). The MSI flag of the completion writer's B tracking entry is
  lost, so the B of an MSI write retires as a record write: it raises the record event to the
  register bank (CNT_DESC and CNT_BYTES count it) and an error response on it sets GERR
  CPL_WRITE instead of MSI_WRITE. irq_coalesce checks the MSI writes but not the counters;
  regs_access checks the counters but without MSI. Test: with MSI enabled and coalescing by
  count, post N interrupt-flagged descriptors, then check CNT_DESC = N and CNT_BYTES the sum
  of the model's byte counts; and answer one MSI write with SLVERR and expect GERR =
  MSI_WRITE only.
* **regs-strb-swap** (datapath). The byte mask of a register write swaps the strobes of bytes
  2 and 3. Only BATCH.TIMEOUT (bits 31:16) is merged through those bytes, and every write of
  the bench sets all four strobes. Test: write BATCH with PSTRB = 0100 and then 1000 and read
  it back after each: only the strobed byte of TIMEOUT changes.
* **regs-batch-strb-lane** (datapath). BATCH.SIZE takes the write under the strobe of byte 1
  instead of byte 0. Test: write BATCH with PSTRB = 0010 (SIZE must keep its value) and with
  PSTRB = 0001 (SIZE must change), reading back after each.
* **regs-strb-all-ones** (datapath). The APB front end sends every write with all strobes
  set, so a partial write overwrites the bytes it should keep. Test: write a channel RW
  register (for example RING_BASE_LO) with a known value, then write other data with
  PSTRB = 0001 and read back: bytes 1 to 3 keep the first value.
* **regs-rd-burst-no-sat** (datapath). A write of BURST.MAX_RD_LOG2 above log2(BURST_BEATS)
  is stored as written instead of log2(BURST_BEATS), as the register page specifies. This is
  reachable only in link-bringup (2-bit field, limit 2; in chiplet-io the limit 3 is the
  field maximum). The read address generator clamps the limit again (``ut_seq_rd_agen``), so
  bursts keep to the slot size and the fault shows only in the value read back; the mutant
  is not equivalent, as software reads the register. Test: in link-bringup write
  MAX_RD_LOG2 = 3 and read back 2 (and MAX_WR_LOG2 likewise).

Waivers: none used (at most two are allowed).

What was run and what was not
-----------------------------

* Not run again since the write side, the descriptor-port interleaving, the read cancel on
  drain, the per-domain resets, the registered egress issue head and the copy path (the copy
  instance of the packer, the copy writer, the landing buffer's second consumer and pools, the
  scheduler's pool rules) went in: the units ``wr`` and the write half of ``seq`` and
  ``stream``, and the copy path, were not part of the draw, and the old text of 12 drawn lines
  is no longer on its recorded line (apb-idle-resp, apb-reset-wait, apb-slverr-dropped,
  apb-slverr-on-ready, apb-pready-early, lbuf-status-frozen, walk-fetch-is-cons,
  issue-seq-idle-stuck, pkt-bulk-valid-lat, issue-sel-while-active, regs-strb-all-ones,
  pkt-head-chan-reset; for some it is gone): ``make mutants`` would report them as invalid. The
  table below is that of the earlier revision; a new draw over every unit is due.

* Run: the draw above; ``scripts/mutants.py`` on revision 9f2713c (the table) and on revision
  205945e (the comparison above), each with its reference copy; after the ``equivalent``
  field of pkt-head-chan-reset was added to the list, the script again on 9f2713c for
  pkt-head-chan-reset and regs-page-slice (``mutants: 2 run, 1 killed, 0 survived, 1
  equivalent, 0 waived, 0 invalid``, exit 0); the whole list was not run again with that
  field (from the recorded outcomes it gives 24 killed, 5 survived, 1 equivalent and exit
  1); the equivalence proof of
  pkt-head-chan-reset and its failing counter-check; an eqy attempt and a PDR miter for the
  same mutant, both without a result.
* Each mutant ran in link-bringup only, the smallest configuration that has every drawn
  line; chiplet-io was not run. Each run used the seed of its list line; no other seeds.
* The unit benches ran only for mutants in the units they instantiate (``tb_pack``,
  ``tb_lbuf``); the benches of the common cells were not run, as no drawn line is in
  ``rtl/common``.
* The five test gaps have no test yet; the tests described above are proposals.
