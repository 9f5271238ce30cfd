Unit tests of the common cells
==============================

Function
--------

Each common cell of :doc:`common` has a self-checking unit test in ``dv/unit/<cell>/``,
written from the cell's contract (its header comment, its port list and :doc:`common`), not
from its implementation. Expected values come from a reference model inside the bench (queue
models, a cycle model of the register slice, a pointer walk for the arbiter, a delay line of
samples for the synchronizers, array models for the RAMs, a latch model for the clock gate and
a lane-by-lane rotation for the rotator). The checkers bound to the cells stay attached; the
benches check the contract on their own as well (see the fault table below). The SEC-DED
cells have one bench, ``dv/unit/ut_ecc`` (below and :doc:`common`, SEC-DED ECC).

Layout and conventions
----------------------

* ``dv/unit/<cell>/tb_<cell>.sv``: the top module ``tb_<cell>``. It instantiates one case
  module per parameter set, all running in parallel, each with its own clock, reset and
  random stream, and prints exactly one line ``RESULT: PASS <cell>`` (then ``$finish``) or
  ``RESULT: FAIL <cell>: <reason>`` (then ``$fatal``). The reason names the failing case, the
  time and the first mismatch; each case also prints its first eight mismatches as
  ``ERROR`` lines. A cycle watchdog (a count of 2 ns cycles) fails the bench if a case does
  not finish.
* ``dv/unit/<cell>/tb_<cell>_case.sv``: one parameter set (the case module), listed in
  ``dv/unit/<cell>/files.f``.
* ``dv/unit/unit.list``: the runs, ``<cell> <configuration> <seed>``. The cells do not
  depend on the configuration: every bench runs in chiplet-io, on seeds 1 and 2.
* Random stimulus comes from a xorshift generator in each case, seeded from ``+UT_SEED`` and
  the case number, so a run is repeatable from its seed. Random initial state comes from the
  build and run options of the suite (``--x-assign unique --x-initial unique``,
  ``+verilator+rand+reset+2``); words of the RAMs are compared only after the bench has
  written them.
* Single-clock benches change inputs on the falling edge and compare on the rising edge.
  Every case also ends with scenario counts (for example writes offered to a full FIFO,
  acknowledges in the ``dst_req`` cycle, all rotate amounts used) and fails if a scenario
  did not happen, so that a bench cannot pass without exercising what it claims.

Run them with ``python3 scripts/run_tests.py --only ut_`` from the repository root.

What each bench checks
----------------------

``ut_fifo`` (DEPTH 1, 2, 3, 5, 8; WIDTH 7 to 32)
   Random writes, reads and flushes with random valid and ready: balanced, writer-heavy and
   reader-heavy. In every cycle ``rd_valid``, ``level`` and ``wr_ready`` (not full, or
   ``rd_ready``) against a queue model, the head entry on every read, no fall-through. Flush:
   a read in the flush cycle takes the head, the write of that cycle is discarded, the FIFO
   is empty in the next cycle. Throughput in cycles: with a write and a read offered in
   every cycle for 64 cycles, 64 writes and 63 reads from empty and 64 and 64 at full.
   Within each cycle, ``rd_valid``, ``rd_data`` and ``level`` do not change when any input
   changes, and ``wr_ready`` changes only with ``rd_ready``. Three resets at random times in
   the middle of traffic: empty at once.

``ut_reg_slice`` (WIDTH 1, 8, 33, 64)
   A cycle model of the output register and the skid register (``in_ready`` = skid register
   empty; a beat that meets a held output goes to the skid register, which refills the
   output first) gives ``out_valid``, ``out_data`` and ``in_ready`` in every cycle; a
   scoreboard queue checks order, loss, duplication and at most two beats inside. 64 beats
   in and 63 out in 64 cycles with both sides always ready. No output changes when an input
   changes inside a cycle. Three resets in the middle of traffic.

``ut_rr_arb`` (N 1, 2, 3, 5, 8, 16)
   A pointer model (last advanced grant, ``N-1`` after reset; the grant is the first request
   after it, found by walking the positions in cyclic order) gives ``grant``, ``grant_idx``
   and ``grant_valid`` at the clock edge and inside the cycle. Fresh random requests, and
   requests held until granted; random ``advance``, also without a request. Fairness: a held
   request is granted within ``N`` advanced grants (and a wait of ``N-1`` grants must have
   occurred). With all requesting and ``advance`` in every cycle, one grant per cycle in
   index order for four rounds. ``advance`` flipped inside a cycle does not change the
   grant. After each reset (three in the middle of traffic) requester 0 wins.

``ut_sync_bit`` (STAGES 2, 3, 4; RESET_VAL 0 and 1)
   ``d`` is a flop of a second clock: 10 ns source into a 2 ns destination, 2 ns into 10 ns,
   7 ns into 3 ns, with phase offsets such that no source edge meets a destination edge; it
   toggles rarely, often, and in every source cycle. A delay line of ``STAGES`` samples of
   ``d`` taken at the destination edges gives ``q`` after every edge: latency exactly
   ``STAGES`` destination cycles. ``q`` changes only at a destination edge; an asynchronous
   reset (four in the middle of traffic) gives ``RESET_VAL`` at once.

``ut_reset_sync`` (STAGES 2, 3, 4; clocks 2 ns and 10 ns)
   300 reset pulses per case at random times in both clock phases, from a fraction of a
   cycle to four cycles long. ``rst_n_out`` falls at once with ``rst_n_in``, stays low while
   it is low, rises exactly at the ``STAGES``-th rising edge after the release (an edge
   counter in the bench), and changes at no other time.

``ut_cdc_handshake`` (five clock pairs, request and response widths 1 to 64)
   Clocks: 10 ns source with 2 ns destination and the reverse, 6 ns with 6.3 ns (the phase
   sweeps), two 5 ns clocks a quarter period apart, 2 ns with 2.2 ns; periods and offsets
   such that no edge of one clock meets an edge of the other. The source starts a transfer
   whenever it is not busy (back to back, or after random idle cycles) and changes
   ``src_req_data`` in all other cycles; the destination acknowledges after 0 to 4 cycles
   (0 = in the ``dst_req`` cycle) with random data and drives random ``dst_rsp_data``
   otherwise. Checked: one ``dst_req`` per start, with the start's data, held until the
   acknowledge; ``dst_req`` sampled high at the third ``dst_clk`` edge after the start edge
   (high after the second); one ``src_done`` per acknowledge with its data, sampled at the
   third ``src_clk`` edge after the acknowledge edge; ``src_busy`` high from the cycle after
   the start to ``src_done`` and low again within a bound of source cycles (return to zero);
   no ``src_fail`` without a reset; ``src_rsp_data`` stable until the next acknowledge.
   Resets in the middle of traffic: both domains together (three times), the source alone
   (three times: the request in flight is delivered at most once, with its data, and its
   acknowledge gives no ``src_done``) and the destination alone (twice short, twice long
   while the source keeps starting: the open transfer ends with ``src_fail`` within 12
   source edges, or ``src_done`` if its acknowledge had been given; a failed request never
   reaches the destination). The case fails unless at least 10 resets met a transfer in
   flight and at least one transfer failed with its request raised; after each reset the
   following transfers must complete.

``ut_ram_1p`` (WIDTH x DEPTH 8 x 2, 32 x 16, 13 x 20, 64 x 64, 512 x 64, 16 x 300)
   Random idle, write and read cycles, a write sweep followed by a read in every cycle, and
   reads followed by a write of the same word. ``rdata`` equals the model word in the cycle
   after the read and holds until the next read, across idle cycles and writes (also to the
   same word); it does not change when an input changes inside a cycle.

``ut_ram_1r1w`` (WIDTH x DEPTH 8 x 2, 46 x 32, 64 x 33, 103 x 128, 363 x 4, 512 x 128)
   Independent random write and read ports, a write and a read in every cycle, and at least
   100 reads of a word written in the same cycle with different data: ``rd_data`` is the
   model word in the cycle after ``rd_en`` (the old word for a same-cycle write) and holds
   until the next ``rd_en``, also across writes of the same word; it does not change when an
   input changes inside a cycle.

``ut_clock_gate`` (clocks 2 ns and 10 ns)
   ``en`` and ``test_en`` change zero, one or two times in each clock phase at random times,
   never on an edge. The model latches ``en | test_en`` at each rising edge. ``gclk`` rises
   in the same time step as ``clk`` exactly when the latched enable is set, falls with
   ``clk``, is low through the low phase, is not cut or extended by an enable change in the
   high phase, and changes at no other time; the number of ``gclk`` pulses equals the number
   of enabled cycles.

``ut_byte_rotator`` (LANES 8 and 64 with STAGES 1, 2, 3; LANES 2 with 1; LANES 16 with 3)
   Random data, rotate amounts (every amount used), sideband (1 to 16 bits), ``in_valid``
   and ``en`` (long runs, single low cycles, holds of up to 11 cycles). The expected beat is
   built lane by lane (output lane j takes input lane (j - rot) mod LANES) and moves through
   a model pipeline that advances only with ``en``: ``out_valid``, ``out_data`` and
   ``out_side`` equal its last entry in every cycle, that is exactly ``STAGES`` enabled
   cycles later, held while ``en`` is low. 100 beats in and 100 - ``STAGES`` out in 100
   cycles with ``en`` and ``in_valid`` high. No output changes when an input changes inside
   a cycle. Three resets in the middle of traffic clear ``out_valid`` at once.

``ut_ecc`` (DW 45, 64, 65, 128, 512; ``ut_ecc_inj`` N 1, 3, 5; ``ut_ecc_evt`` N 1, 3, 20)
   ``ut_ram_1r1w_ecc`` and ``ut_ram_1p_ecc`` with DEC_REG 0 and 1 and ``ut_fifo_ecc`` of
   each width get one injection plan: random data written with every single-bit position,
   positions at and beyond TW, random double errors and clean writes. Every read's data,
   ce, ue (and ``rd_err_addr``) against the bench package's reference model at the
   documented latency; ce and ue low in cycles without a read result. Known-answer words of
   ``scripts/gen_ecc.py`` check the encoder's check bits and a clean decode.
   ``ut_ecc_inj`` and ``ut_ecc_evt`` against models of their contracts. Not in the planted
   fault table below.

Planted faults
--------------

To show that every bench fails when its cell is broken, one realistic one-line fault was
planted in each cell. These are deliberate test bugs, applied to a copy of the cell outside
``rtl/`` (the cells in ``rtl/`` were not changed): the bench was built with the copy in place
of ``rtl/common/<cell>.sv`` in the file list and run on seed 1. Each bench was built twice:
with all checkers, as the suite builds it, and with the cell's own bound checker left out of
the list, to show that the bench's own checks find the fault. A bound checker that fires
stops the run with an assertion error before the bench prints its result, which the suite
counts as a failure. ``ut_sync_bit``, ``ut_reset_sync`` and ``ut_clock_gate`` have no
checker, and the RAM checkers check only the controls, so there both builds give the bench's
own result.

.. list-table::
   :header-rows: 1
   :widths: 12 40 24 24

   * - Cell
     - Planted fault (old text -> new text), a deliberate test bug in a copy
     - Result with all checkers
     - Result of the bench alone
   * - ut_fifo
     - ``assign wr_ready = !full || rd_ready;`` -> ``assign wr_ready = !full;``
     - FAIL: assertion ``a_wr_ready`` of ``ut_fifo_chk``
     - ``RESULT: FAIL``: wr_ready does not follow rd_ready when full (DEPTH 1)
   * - ut_reg_slice
     - ``out_data_q <= skid_valid_q ? skid_data_q : in_data;`` ->
       ``out_data_q <= in_data;``
     - FAIL: assertion ``a_data_order`` of ``ut_reg_slice_chk``
     - ``RESULT: FAIL``: out_data differs from the model (WIDTH 1)
   * - ut_rr_arb
     - ``upper_mask[i] = (IDX_W'(i) > last_idx_q);`` ->
       ``upper_mask[i] = (IDX_W'(i) >= last_idx_q);``
     - FAIL: assertion ``a_fair`` of ``ut_rr_arb_chk``
     - ``RESULT: FAIL``: after reset with all requesting, requester 1 granted (N 2)
   * - ut_sync_bit
     - ``assign q = sync_q[STAGES-1];`` -> ``assign q = sync_q[STAGES-2];``
     - ``RESULT: FAIL``: q differs from the delay line (STAGES 2)
     - same
   * - ut_reset_sync
     - ``.STAGES   (STAGES),`` -> ``.STAGES   (STAGES_MIN),``
     - ``RESULT: FAIL``: rst_n_out rose 2 edges after the release (STAGES 3)
     - same
   * - ut_cdc_handshake
     - ``assign dst_ack_en = dst_ack && (dst_pending_q || dst_req);`` ->
       ``assign dst_ack_en = dst_ack && dst_pending_q;``
     - FAIL: assertion ``a_done_bound`` of ``ut_cdc_handshake_chk``
     - ``RESULT: FAIL``: no src_done 3 src_clk edges after dst_ack, and the watchdog
   * - ut_ram_1p
     - ``if (en && !we) rdata_q <= mem_q[addr];`` -> ``if (en) rdata_q <= mem_q[addr];``
     - ``RESULT: FAIL``: rdata differs from the model word (8 x 2)
     - same
   * - ut_ram_1r1w
     - ``if (rd_en) rd_data_q <= mem_q[rd_addr];`` ->
       ``if (rd_en) rd_data_q <= (wr_en && wr_addr == rd_addr) ? wr_data : mem_q[rd_addr];``
     - ``RESULT: FAIL``: rd_data differs from the model word (8 x 2)
     - same
   * - ut_clock_gate
     - ``assign gclk = clk && en_latch;`` -> ``assign gclk = clk && (en || test_en);``
     - ``RESULT: FAIL``: gclk fell away from a falling clock edge (2 ns clock)
     - same
   * - ut_byte_rotator
     - ``assign load_en = en && valid_s[s];`` -> ``assign load_en = valid_s[s];``
     - FAIL: assertion ``a_out_data`` of ``ut_byte_rotator_chk``
     - ``RESULT: FAIL``: out_data differs from the model (8 lanes, 1 stage)

What was run
------------

On revision ``ea35e9f`` (the ten benches of the cells before the SEC-DED cells and before
the one-sided resets of ``ut_cdc_handshake``):

* Verilator 5.052 with the options of the suite, chiplet-io file lists with all checkers:
  all ten benches pass on seeds 1 and 2 through ``scripts/run_tests.py --only ut_``, and
  on seeds 3 to 12 run by hand.
* The ten planted faults above, seed 1, both builds: every bench fails.
* The benches were not built in link-bringup (the cells do not depend on the
  configuration).

Later runs of the benches are those of ``make test`` (every line of ``dv/unit/unit.list``,
``ut_ecc`` and the one-sided resets included; the README gives the suite's result and
revision); this page records no later run of the planted faults.

Not covered
-----------

* The macro-mapped forms of ``ut_ram_1p`` and ``ut_ram_1r1w`` and the library clock gate of
  ``ut_clock_gate`` (all with ``SYNTHESIS`` defined): the platform has no simulation models
  of the macros, so only the behavioral forms are tested.
* ``ut_cdc_handshake``: a ``src_start`` while busy and a ``dst_ack`` without a pending
  request, which the cell ignores, are not driven, as the bound checker treats both as
  protocol violations. The extra cycle of a late-resolving synchronizer flop cannot occur
  in an RTL simulation; the benches check the nominal latency exactly.
* ``ut_byte_rotator``: the split of the rotate amount over the stages is not visible at
  the ports; the benches check the end-to-end rotation and latency.
