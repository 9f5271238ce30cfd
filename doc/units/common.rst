Common cells (common)
=====================

Function
--------

The common cells are the building blocks that every unit of the engine instantiates, and the
technology wrappers behind which the design keeps its RAMs, clock gates and synchronizers.
Each cell is parameterized, checks its parameters at elaboration (``$fatal``), and states its
contract in its header comment.

==================  =========================================================================
Cell                Function
==================  =========================================================================
ut_fifo             synchronous flop FIFO, any depth of at least 1, full throughput, flush
ut_reg_slice        two-entry register slice (skid buffer), all outputs from flops
ut_rr_arb           round-robin arbiter, 1 to 16 requesters, combinational one-hot grant
ut_sync_bit         level synchronizer of one bit, STAGES flops (at least 2)
ut_reset_sync       reset synchronizer, asynchronous assert, synchronous deassert
ut_cdc_handshake    pulse-and-acknowledge handshake synchronizer with request and response data
ut_ram_1p           one-port synchronous RAM wrapper, asap7 fakeram macros in synthesis
ut_ram_1r1w         one-read one-write synchronous RAM wrapper, asap7 fakeregfile macros
ut_clock_gate       clock-gate wrapper, asap7 integrated clock gate cell in synthesis
ut_byte_rotator     pipelined rotator of up to 64 byte lanes with a sideband
==================  =========================================================================

The cells belong to no channel: they have no busy vector, no drain, halt or abort input and
no error reporting. The unit that instantiates a cell counts the cell's contents in its own
busy vector and uses ``flush`` (ut_fifo) to discard them.

Interfaces
----------

The cells follow the handshake conventions of :doc:`../interfaces`: a transfer takes place in
a cycle in which valid and ready are both high, and "from flops" means a function of the
cell's flops only. All cells run on one clock except ``ut_cdc_handshake`` (two clocks) and
``ut_clock_gate``. Resets are active low and asynchronous; the RAM wrappers and the clock
gate have no reset.

ut_fifo
-------

Parameters ``WIDTH`` (at least 1) and ``DEPTH`` (at least 1, not necessarily a power of two).

* Storage: a circular buffer of ``DEPTH`` separate registers of ``WIDTH`` bits (never an
  inferred memory, so the synthesis memory limit does not apply), a write pointer, a read
  pointer and an occupancy count (``level``). No data moves between entries.
* Latency: an entry written in cycle N is readable in cycle N+1 (no fall-through).
* ``rd_valid`` (level not zero), ``rd_data`` (the head entry, a multiplexer of the entry
  registers by the read pointer) and ``level`` are from flops.
* ``wr_ready`` is "not full, or a read in this cycle": one write and one read per cycle are
  sustained, also when the FIFO is full. This is the only combinational path through the
  cell (``rd_ready`` to ``wr_ready``); a writer must not make ``rd_ready`` depend on
  ``wr_ready`` of the same FIFO.
* ``flush`` clears the pointers and the count: the FIFO is empty in the next cycle, and a
  write accepted in the flush cycle is discarded. A read in the flush cycle still takes the
  head entry shown in that cycle.

ut_reg_slice
------------

Parameter ``WIDTH``. An output register and a skid register. ``in_ready`` is high while the
skid register is empty; a beat that arrives while the output register is held (``out_valid``
high, ``out_ready`` low) is kept in the skid register, which refills the output register
before any new input. Latency 1 cycle, one transfer per cycle sustained, at most two beats
inside. ``out_valid``, ``out_data`` and ``in_ready`` come straight from flops, so the slice
cuts both the forward and the backward timing path.

ut_rr_arb
---------

Parameter ``N``, 1 to 16. A register holds the index of the last advanced grant (reset value
``N-1``, so requester 0 has the highest priority after reset). The grant is the first request
after that index in cyclic order: a mask of the positions above the index selects the upper
requests, and if there are none, all requests; a priority encoder takes the lowest set bit.
``grant``, ``grant_idx`` and ``grant_valid`` (= any request) are combinational from ``req``
and the register; ``advance`` does not enter the grant path. With ``advance`` high (and a
grant) the index register takes the granted index, so the next grant starts after it. A
requester that holds its request is granted with ``advance`` within ``N`` advanced grants.
For 16 requesters the path is a 16-bit compare mask, a 16-bit priority chain and a 4-bit
encoder.

ut_sync_bit and ut_reset_sync
-----------------------------

``ut_sync_bit``: ``STAGES`` flops (at least 2) in the destination domain, asynchronous reset
to ``RESET_VAL``, latency ``STAGES`` destination cycles. The asap7 library has no dedicated
synchronizer cell, so the behavioral flops are the synthesized form; the chain has no logic
between its stages.

``ut_reset_sync``: a ``ut_sync_bit`` with reset value 0 and constant input 1, reset by the
incoming reset. The output falls with the input at once and rises ``STAGES`` clock edges
after the input rises (2 by default).

ut_cdc_handshake
----------------

Parameters ``REQ_W``, ``RSP_W`` and ``HOLD_CYC`` (default 8). One transfer at a time between
two unrelated clocks, as a four-phase handshake of levels; each side is reset by its own
reset alone, and either may be reset while the other runs.

Crossing signals, each through a common cell (no multi-bit value is sampled while it
changes):

* request (source to destination, ``ut_sync_bit``, reset value 1: taken as high until
  sampled);
* acknowledge (destination to source, ``ut_sync_bit``, reset value 1): the response is in
  the destination's response register;
* ready (destination to source, ``ut_sync_bit``, reset value 0): idle, armed, request seen
  low;
* alive (destination to source, ``ut_sync_bit``): the destination has seen the link level
  low since its last reset;
* destination reset (to the source, ``ut_reset_sync`` then ``ut_sync_bit``): captured at
  once, released two source edges after the reset ends, so a reset of any length is seen;
* link (source to destination, ``ut_sync_bit``; also through ``ut_reset_sync`` as the reset
  of the ready flop, which it clears at once while low): the source sees the destination up.
  The link flop is also cleared at once by the captured destination reset.

* Source. ``src_start`` while ``src_busy`` is low opens a transfer and captures
  ``src_req_data``. The source sees the destination *up* when alive is high and no
  destination reset was captured since. Up: the request level rises with the start. Down:
  the start is held (no request) until the destination is up and ready, then the request
  rises; if the destination stays down for ``HOLD_CYC`` source cycles the transfer ends with
  ``src_fail`` and no request. A raised request ends with ``src_done`` when the acknowledge
  arrives (``src_rsp_data`` valid with it), or with ``src_fail`` as soon as the destination
  is seen down (the request is withdrawn and never raised again; a down view wins over an
  acknowledge arriving in the same cycle). ``src_done`` and ``src_fail`` are one-cycle pulses
  from flops. ``src_busy`` is high from the cycle after the start until the destination is
  idle and ready again after the transfer (return to zero); a start while busy is ignored.
* Destination. ``dst_req`` is a one-cycle pulse when the request level is seen high while
  the destination is idle and armed; ``dst_req_data`` (the source's register) is stable from
  then until the acknowledge. ``dst_ack`` in the ``dst_req`` cycle or later captures
  ``dst_rsp_data`` and raises the acknowledge level, which falls when the request is seen
  low; then ready rises. A ``dst_ack`` without a pending request is ignored.
* Destination reset alone. The destination half returns to idle; alive is low. The source
  sees the reset within 2 source edges (3 when a synchronizer flop resolves late), fails a
  waiting transfer and holds new starts (above). Alive stays low until the destination sees
  the source's link level low, which the source shows only after it has seen alive low or
  the captured reset; the destination is armed again only once the link level is high after
  that, with the request low. So a request raised before the source saw the reset, or a
  failed one, is never taken after the reset: no request is served twice or after its
  ``src_fail``.
* Source reset alone. The request level falls (return to zero for the destination, which
  completes a request it already took, and may still take a request whose level it had
  sampled: that request, started before the reset, is served once with its data; its
  acknowledge gives no ``src_done``). The link level is low during the source reset, which
  clears ready at once, so the source starts again only after the destination is idle with
  the request seen low: the request data register never changes under a request being
  served, and no request reaches the destination out of nothing.
* Latency without resets: ``dst_req`` is high after the second ``dst_clk`` edge that follows
  the ``src_clk`` edge raising the request (one edge more if the first synchronizer flop
  resolves late); ``src_done`` likewise on ``src_clk`` after ``dst_ack``. The return to zero
  takes about three destination and three source edges more before ``src_busy`` falls.

ut_ram_1p and ut_ram_1r1w
-------------------------

Parameters ``WIDTH`` and ``DEPTH``. Synchronous RAMs with registered read data and no reset.

* ``ut_ram_1p``: one access per cycle; ``en`` and ``we`` write, ``en`` without ``we`` reads;
  ``rdata`` is valid the cycle after the read and holds until the next read.
* ``ut_ram_1r1w``: one write and one read per cycle; ``rd_data`` is valid the cycle after
  ``rd_en`` and holds until the next read. A read of the address written in the same cycle
  returns the old data.
* No write mask in either wrapper.

In simulation, and in synthesis for arrays of at most 4,096 bits, the wrapper is a behavioral
model (an array written in ``always_ff``, the read data in a register); synthesis turns such an
array into flops. With ``SYNTHESIS`` defined, an array over 4,096 bits is built from the asap7
macros, instantiated by name (the flow provides them from its LEF and LIB files; they are not
part of the project). The macro is chosen by depth, tiled in width (the unused data bits of
the last column are written zero and not read) and, where ``DEPTH`` exceeds the macro depth,
tiled in depth (the high address bits select a row of macros; a registered row select picks
the read data).

============  ===============  =====================================================
Wrapper       Depth            Macro (pins)
============  ===============  =====================================================
ut_ram_1p     up to 64         fakeram7_64x256 (clk, ce_in, we_in, addr_in, wd_in, rd_out)
ut_ram_1p     65 to 128        fakeram7_128x64
ut_ram_1p     129 to 256       fakeram7_256x256
ut_ram_1p     over 256         fakeram7_2048x39
ut_ram_1r1w   up to 32         fakeregfile_32x46 (wclk, wen_in, waddr_in, wdata_in, wmask_in,
                               rclk, ren_in, raddr_in, rdata_out)
ut_ram_1r1w   33 to 64         fakeregfile_64x64
ut_ram_1r1w   over 64          fakeregfile_128x64
============  ===============  =====================================================

The fakeregfile write mask is tied to all ones and both its clocks to ``clk``. The macros
have no functional model in the platform, and their output is not defined in a cycle
without a read, so around the macros the wrapper keeps a one-bit "read last cycle" flag and a
``WIDTH``-bit hold register: ``rdata`` is the macro output in the cycle after a read and the
hold register afterwards. This adds ``WIDTH`` flops and a 2:1 multiplexer after the macro
output to every macro-mapped wrapper. The old-data rule of ``ut_ram_1r1w`` relies on the
fakeregfile macro reading before it writes at the same edge, which its timing model (both
ports on the rising edge) does not contradict but cannot confirm.

Mapping of the stores (words x stored bits, the data with its SEC-DED check bits; the
widths are computed from the structs and parameters of the RTL, not read from a netlist):

==============================  ==========  =============================  ===============
Store (wrapper)                 chiplet-io  Macros in chiplet-io           link-bringup
==============================  ==========  =============================  ===============
landing buffer bank (1p)        64 x 576    3 fakeram7_64x256 per bank     16 x 72, flops
descriptor prefetch (1r1w ECC)  64 x 562    9 fakeregfile_64x64            4 x 526, flops
completion queue (1r1w ECC)     128 x 158   3 fakeregfile_128x64           8 x 158, flops
write buffer, ingress share     64 x 576    9 fakeregfile_64x64            16 x 72, flops
(1r1w ECC)
write buffer, bulk copy part    64 x 576    9 fakeregfile_64x64            16 x 72, flops
(1r1w ECC)
write buffer, latency copy      16 x 576    13 fakeregfile_32x46           4 x 72, flops
part (1r1w ECC)
==============================  ==========  =============================  ===============

The landing buffer has 4 banks (``ut_lbuf_banks``, a ``ut_ram_1p`` of data and check bits
per bank), so 12 fakeram7_64x256 in all; chiplet-io has 55 macros by this rule. The
descriptor word is 499 data bits in chiplet-io and 464 in link-bringup, the completion
transfer entry 137 bits.

ut_clock_gate
-------------

Behavioral form: a latch transparent while ``clk`` is low holds ``en | test_en``, and
``gclk = clk & latch``. A change of the enables while ``clk`` is high cannot cut or extend a
``gclk`` pulse; ``gclk`` has no added latency. With ``SYNTHESIS`` defined the wrapper is the
asap7 integrated clock gate ``ICGx1_ASAP7_75t_R`` (CLK, ENA, SE, GCLK), with ``test_en`` on
its scan enable.

ut_byte_rotator
---------------

Parameters ``LANES`` (a power of two, 2 to 64), ``SIDE_W`` and ``STAGES`` (1 to 3, at most
log2(``LANES``)). Output lane (i + rot) mod ``LANES`` is input lane i.

* Pipeline: ``STAGES`` register stages, latency exactly ``STAGES`` cycles with ``en`` high.
  Stage s applies the bits ``[rot_lo(s)-1 : rot_lo(s+1)]`` of the rotate amount, with
  rot_lo(s) = log2(LANES) x (STAGES - s) / STAGES, most significant bits first: for 64 lanes
  one stage rot[5:0], two stages rot[5:3] then rot[2:0], three stages rot[5:4], rot[3:2],
  rot[1:0]. Each rotate bit is one 2:1 level that rotates by a constant number of lanes, so a
  stage of three bits is three 2:1 levels (one 8:1 selection per output bit), and the
  single-stage form of 64 lanes is six 2:1 levels (three 4:1 levels).
* The rotate bits that later stages still need, the sideband and the valid bit travel with
  the data. ``en`` low holds every stage; inputs are taken only in cycles with ``en`` high.
* Storage: per stage one valid flop (reset), ``LANES`` x 8 data flops, ``SIDE_W`` sideband
  flops and the remaining rotate bits; the data, sideband and rotate flops load only with
  ``en`` and a valid beat and have no reset.

SEC-DED ECC
-----------

Cells ``ut_ecc_enc``, ``ut_ecc_dec``, ``ut_ecc_wr``, ``ut_ecc_rd``, ``ut_ram_1r1w_ecc``,
``ut_ram_1p_ecc``, ``ut_fifo_ecc``, ``ut_ecc_inj`` and ``ut_ecc_evt``; package ``ut_ecc_pkg``
(generated by ``scripts/gen_ecc.py``, not edited by hand).

* Wrappers: the three storage wrappers share their ECC body. ``ut_ecc_wr`` (encoder and
  injection, combinational) makes the stored word ``{check, data}`` of a write;
  ``ut_ecc_rd`` (the decoder with the read-valid flop and the read address, one more
  address register with DEC_REG = 1) decodes the word a RAM returns the cycle after a read.
  ``ut_ram_1r1w_ecc`` and ``ut_ram_1p_ecc`` are ``ut_ecc_wr``, their RAM and ``ut_ecc_rd``;
  ``ut_fifo_ecc`` is ``ut_ecc_wr``, its FIFO and a combinational ``ut_ecc_dec`` of the head
  entry. Each has the ports of its plain cell plus ``rst_n`` (the RAMs), ``wr_inj`` and
  ``inj`` on the write side and ``rd_ce`` and ``rd_ue`` on the read side (the RAMs also
  ``rd_err_addr``).

* Code: Hsiao single-error-correcting, double-error-detecting code. A word of DW data bits is
  split into codewords of 64 data bits, the last one shorter when DW is not a multiple of
  64. A codeword of k data bits has r check bits, the smallest r of at least 4 with
  2**(r-1) >= k + r. Data columns of the parity-check matrix have odd weight (3 first, then
  5, then 7), are distinct, and are chosen lowest weight first and balanced over the rows
  (row weights 26 for each of the 8 rows of the (72,64) code); check bits have the identity
  columns. ``ut_ecc_pkg::ecc_check_w(DW)`` gives the check width CW; the stored word is
  ``{check, data}`` of TW = DW + CW bits: bit b < DW is data bit b, bit b >= DW check bit
  b - DW; codeword c holds data bits 64c and up and check bits 8c and up.
* Widths: DW 512: 8 codewords, CW 64, TW 576. DW 128: CW 16, TW 144. DW 64: CW 8, TW 72.
  Shorter codewords: k = 1 to 4: r = 4; k = 5 to 11: r = 5; k = 12 to 26: r = 6;
  k = 27 to 57: r = 7; k = 58 to 64: r = 8. Examples for control widths: DW 32: CW 7;
  DW 45: CW 7; DW 103: CW 15 (64 + 39); DW 65: CW 12 (64 + 1).
* Decode: per codeword one XOR tree per check bit (the syndrome), then a one-hot correction
  (data bit i inverted when the syndrome equals its column, an r-bit compare): the data path
  is the syndrome tree, one compare and one XOR, about nine levels for a 72-bit codeword.
  A syndrome equal to a data or check column is a corrected error (ce; a check-bit error
  leaves the data as read); any other non-zero syndrome is uncorrectable (ue) and that
  codeword's data passes as read. ce and ue of a word are the OR over its codewords (one word
  may show both; one codeword never).
* Latency: ``ut_ecc_enc`` and ``ut_ecc_dec`` with REG = 0 are combinational; REG = 1 adds a
  register after the syndromes (one cycle, ``valid``/``valid_out``). ``ut_ram_1r1w_ecc`` and
  ``ut_ram_1p_ecc``: rd_data, rd_ce, rd_ue and rd_err_addr the cycle after the read with
  DEC_REG = 0, two cycles with DEC_REG = 1; rd_ce and rd_ue are one-cycle pulses per read.
  ``ut_fifo_ecc``: combinational decode of the head entry, rd_ce and rd_ue with rd_valid (the
  user counts at the pop). Each wrapper holds one array of TW bits (no second array).
* Injection: a write with ``wr_inj`` high stores the word with bit ``inj.bit0`` inverted, and
  ``inj.bit1`` too with ``inj.dbl`` (the same position twice inverts it once; positions >= TW
  are ignored). The inverted positions are ``ut_ecc_pkg::ecc_flip_mask(wr_inj, inj)``, one
  bit per position an ``ecc_inj_t`` can name (2**ECC_BIT_W), taken as ``TW'(...)`` by every
  memory that injects: the three wrappers and the units with their own ECC storage
  (``ut_lbuf_banks``, ``ut_wr_btrack``, ``ut_cpl_chan``, ``ut_ingress``, ``ut_egress``).
  ``ut_ecc_inj`` makes ``wr_inj`` of a memory's N instances from ``inj``: with
  ``every``, every writing instance while ``arm`` is high; without it, only the lowest-index
  writing instance, once per arming (cleared while ``arm`` is low). ``wr_inj`` is
  combinational; ``inj_done`` is registered (the cycle after the one-shot write).
* Event merging: ``ut_ecc_evt`` gives the memory's ``ecc_evt_t`` itself: it counts the
  instances with ce and with ue (``ce_cnt``, ``ue_cnt``, saturating at 15) and gives the
  address of the lowest-index instance with ue, else with ce (``addr``, ``addr_ue``),
  registered one cycle after the events and zero without events; ``inj_done`` (from
  ``ut_ecc_inj``), ``halt``, ``halt_chan`` and ``fatal`` are inputs passed through
  unregistered, so each unit times them itself and no unit packs the struct by hand.
* Proved (``dv/formal/ut_ecc``, PDR, ``scripts/formal.py``): for one codeword of DW = 64
  (72,64), 57, 45, 26, 11 and 1 (the shortest, (5,1)), for every data word and every
  position: no error gives the data and neither flag; every single-bit error (data or
  check) is corrected with ce and without ue; every double-bit error gives ue, never ce, and
  the data as read (the task and its run: :doc:`../formal`).
* Unit bench ``dv/unit/ut_ecc`` (``scripts/run_tests.py --only ut_ecc``): DW 45, 64, 65, 128
  and 512 on both RAM wrappers (DEC_REG 0 and 1) and the FIFO, every single-bit position and
  at least 3,000 random double-bit pairs each against a model written from the code
  definition; encoder check bits against known-answer words of ``scripts/gen_ecc.py``;
  ``ut_ecc_inj`` and ``ut_ecc_evt`` against models of their contracts.

Assertions
----------

Checker modules, bound to every instance by a ``bind`` statement in the same file, listed in
``rtl/common/common_chk.f``:

``ut_fifo_chk``
   No write into a full FIFO except together with a read; no read from an empty FIFO;
   ``rd_valid``, ``wr_ready`` and the level consistent with each other and within
   ``DEPTH``; the level equal to the number of entries written and not read; every read
   returns the oldest such entry (a queue model kept from the handshakes, cleared by flush).
``ut_reg_slice_chk``
   Output valid held until ready, output data stable while valid and not ready;
   ``in_ready`` low only while the output is held; output order and capacity (two beats)
   against a queue model.
``ut_rr_arb_chk``
   Grant one-hot or zero, only to a requester, valid exactly when a request is high,
   ``grant_idx`` naming the granted bit; fairness: a requester held high that has seen
   ``N-1`` advanced grants to others gets the next one (a counter per requester, no
   ``[->N]``).
``ut_cdc_handshake_chk``
   Also across a reset of one side alone, with two token pairs (each token written by one
   domain) instead of counts that could wrap. Source domain: no ``src_start`` while busy,
   ``src_busy`` high after a start and while the transfer is open, ``src_done`` and
   ``src_fail`` only for an open transfer and never together, ``src_done`` only after the
   acknowledge of its transfer with its response, an acknowledge returning within four source
   cycles, a raised request failed within four source cycles of a destination reset and a
   held start within ``HOLD_CYC`` more. Destination domain: ``dst_req`` only for a started
   transfer neither delivered nor failed, with that start's data, held until the
   acknowledge; ``dst_ack`` only for a pending request. The reference state starts when both
   resets are low together.
``ut_ram_1p_chk``, ``ut_ram_1r1w_chk``
   No unknown control or address in an enabled access, the address within ``DEPTH``, no
   unknown write data.
``ut_byte_rotator_chk``
   A reference pipeline advanced with ``en`` rotates each input lane by lane; the output
   valid, data and sideband equal it ``STAGES`` enabled cycles later.
``ut_ecc_wr_chk``
   With known inputs, the stored word equals ``{check, data}`` with exactly the positions of
   a loop over the stored bits inverted (``inj.bit0``, and ``inj.bit1`` with ``inj.dbl``,
   with ``wr_inj``), a computation that does not use ``ecc_flip_mask``.
``ut_ecc_rd_chk``
   ``rd`` known; ``ce`` and ``ue`` known and high only in the cycle of a read's result
   (1 + DEC_REG cycles after ``rd``, the checker's own delay line); ``err_addr`` known with
   them.
``ut_ecc_enc_chk``
   With known data, the check bits equal a reference built from the code's columns
   (``ecc_col``), not from the encoder's masks.
``ut_ecc_dec_chk``
   With ``valid_out``: no codeword both corrected and uncorrectable; ``ce`` and ``ue`` the OR
   of the codewords' flags; each codeword's output differs from its input in at most one bit,
   and only in a codeword flagged ce; flags known. Without ``valid_out``, ``ce`` and ``ue``
   low.
``ut_ecc_inj_chk``
   ``wr_inj`` only to writing instances and only while armed; with ``every``, to every
   writing instance; without it, one-hot or zero, to the lowest-index writing instance, at
   most once per arming; ``inj_done`` exactly the cycle after a one-shot injection.
``ut_ecc_evt_chk``
   Against a registered model of the last cycle's inputs: the saturated counts of instances
   with ce and with ue, ``addr_ue``, the address of the lowest-index instance with the
   preferred kind (ue over ce), zero without events; the pass-through fields equal their
   inputs.
``ut_fifo_ecc_chk``, ``ut_ram_1p_ecc_chk``, ``ut_ram_1r1w_ecc_chk``
   ``wr_inj`` known with every write and ``inj`` with an injected write; for the FIFO,
   ``rd_ce`` and ``rd_ue`` known and high only with ``rd_valid``. The inner cells keep their
   own checkers.

``ut_axi_wlen_chk``
   Listed there too, not bound: instanced by the checkers of the write issue and of the
   completion writer, the two AXI4 write managers. Each burst has AWLEN + 1 W beats with
   WLAST on the last, AW lengths and W bursts paired in handshake order (W may lead AW).

The properties use ``disable iff (!rst_n)`` (the RAM checkers have no reset) and none of the
sequence operators ``or``, ``within`` or ``[->N]``.

What was run
------------

The first three bullets are runs on revision ``cb6bc86`` (the ten cells without the ECC
cells); the unit benches that ``make test`` runs are in :doc:`common_tests`.

* Verilator 5.052 ``--lint-only -Wall`` and slang, both configurations, on the top level with
  all checkers: no message from the common cells. Each cell also alone, and with its checker.
  ``ut_sync_bit`` carries one waiver (SYNCASYNCNET on the chain: as a reset synchronizer its
  last stage is both an asynchronous reset and the disable condition of assertions).
* Yosys (``read_slang``, ``hierarchy -check``, ``proc``, ``check -assert``) on each cell with
  default and several other parameter sets: no problem, no latch except the behavioral
  ``ut_clock_gate``. The macro-mapped RAM wrappers and the whole design in both
  configurations elaborate without problems when the macro and standard-cell libraries are
  read as blackboxes first (``read_slang`` defines ``SYNTHESIS``).
* Verilator simulation of every cell with random traffic against an independent reference
  (queue models, an arbiter pointer model, delayed-input comparison, array models, a
  lane-by-lane rotation), random initial state, three seeds, with the checkers bound; the
  RAM wrappers also in their macro-mapped form against functional models of the macros
  written for that run. Those benches were not committed; the macro-mapped forms have no
  bench in the repository (:doc:`common_tests`, Not covered).
* ``ut_cdc_handshake`` on revision ``2b89bf5``: its unit bench (``dv/unit/ut_cdc_handshake``,
  five clock pairs, seeds 1 and 2, see :doc:`common_tests`) with resets of both domains, of
  the source alone and of the destination alone (short and long) under traffic, and the
  formal proof of :doc:`../formal`; the checker runs in the top-level tests.

Not in this release
-------------------

* A library synchronizer cell: asap7 has none, the synchronizers are plain flops.
* Write masks in the RAM wrappers (the macros have none, or it is tied off).
* Depth-efficient macro choice for narrow arrays (one macro type per depth range).
