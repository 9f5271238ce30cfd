Channel controller (ctl)
========================

Function
--------

``ut_chan_ctl`` runs one state machine per channel (``chan_state_e``): run, halt, drain,
abort and error-halt. It turns the register bank's control requests and the units' error
events into the per-channel commands of every unit (``ctl_all_cmd``), and reports the state,
STOPPED, BUSY and the entry into ERROR to the register bank. It decides STOPPED from the
busy vectors of all units, so a channel stops only when no unit holds any of its work.

Interfaces
----------

See :doc:`../interfaces` (configuration and control): ``regs_ctl_req[c]`` (``run`` level,
``run_set``, ``drain_set``, ``abort_set`` pulses), ``regs_all_cfg[c].cont_on_err``,
``fetch_all_err_valid`` / ``cpl_all_err_valid`` with ``err_event_t`` (the channel and the
code are used here), ``all_ctl_ecc_evt`` (the ``ecc_evt_t`` of every protected memory, the
same vector the register bank takes; only ``halt`` and ``halt_chan`` are used here), the
nine ``*_ctl_busy`` vectors, and the outputs ``ctl_all_cmd``,
``ctl_regs_state``, ``ctl_regs_stopped``, ``ctl_regs_busy`` and ``ctl_regs_err_entry``.

States and transitions
----------------------

=================  =========================================================================
From               To (condition)
=================  =========================================================================
any                ABORTING on ``abort_set``
any but ABORTING   DRAINING on ``drain_set``
RUNNING, HALTING   ERROR on an error event of the channel while CONT_ON_ERR is 0, and on
                   an ECC error of the channel whatever CONT_ON_ERR says
STOPPED            RUNNING on ``run_set``
RUNNING            HALTING when ``run`` is 0
HALTING            STOPPED when idle (``run_set`` is ignored: the packer may still
                   have to close the channel's open packet)
ERROR              RUNNING on ``run_set`` when idle (resume: "Flow control, ordering,
                   errors" below); stays ERROR when idle otherwise
DRAINING           STOPPED when idle
ABORTING           STOPPED when idle, with a one-cycle ``ring_reset``
=================  =========================================================================

The rows are in priority order: abort, then drain, then error, then the state's own
transitions. An *ECC error* of channel ``c`` is an ECC halt (some memory's
``ecc_evt_t.halt`` with ``halt_chan`` = ``c``: a poisoned control entry of the channel) or
an error event of the channel with code ECC_UNCORR (poisoned data; :doc:`../registers`,
section "SEC-DED ECC"); it error-halts the channel also with CONT_ON_ERR set, since the
channel's state or data cannot be trusted. A drain request during an abort is ignored, so
the ring reset is not lost. An error event in STOPPED, DRAINING, ABORTING or ERROR, or with
CONT_ON_ERR set (other than an ECC error), changes no state (the register bank still logs
it). ``ecc_evt_t.fatal`` (a
poisoned entry of no known channel) changes no channel's state: it sets GERR.ECC_FATAL in
the register bank. A ``run_set`` while ERROR is not idle is ignored;
software waits for STATUS.STOPPED first. An illegal encoding returns to STOPPED.

**Idle.** A waiting state (HALTING, DRAINING, ABORTING, ERROR) is idle when its command has
been visible to the units for one full cycle and then the OR of the channel's busy bits has
been 0 in two consecutive cycles. The controller keeps, per channel, ``cmd_seen_q`` (low in
the first cycle of a state) and ``idle_cnt_q`` (consecutive clear cycles counted since,
saturating at 2). The two-cycle rule covers a handoff in which one unit's busy bit falls in
the same cycle the next unit's rises; the one-cycle wait covers work accepted in the last
cycle before the command changed.

Commands and timing
-------------------

State, commands and the error-entry pulse are registered together from the next state, so a
request pulse visible in cycle t gives the new state and command in cycle t+1:

====================  ==================================================================
Command               High while
====================  ==================================================================
``accept``            RUNNING
``halt``              HALTING or ERROR
``drain``             DRAINING or ABORTING
``ring_reset``        the first STOPPED cycle after ABORTING (one cycle)
====================  ==================================================================

With the first cycle of a waiting state counted as 1, the earliest idle decision is in cycle
3 and STOPPED is visible in cycle 4; later, STOPPED is visible two cycles after the first
cycle in which the channel's busy bits are all 0 (that cycle and the next clear).
``ctl_regs_stopped`` is STOPPED, or ERROR while idle; it is a function of the state
registers and the busy inputs of the same cycle (both from flops). ``ctl_regs_busy`` is the
OR of the nine busy vectors. ``ctl_regs_err_entry`` pulses in the first ERROR cycle and sets
the channel's IRQ_STATUS.ERR.

With the register bank, a CTRL write whose strobe is in bank cycle 1 gives the request
pulse in cycle 2 and the new command in cycle 3; the bank loads the QoS and direction
shadows in cycle 2, the channel's last STOPPED cycle, so they change together with
``accept``.

State and storage
-----------------

Per channel: the 3-bit state, ``cmd_seen_q``, the 2-bit idle count, the 4-bit command
register and the error-entry flop, 11 flops (176 in chiplet-io, 22 in link-bringup, Yosys
count; the ECC halt decode, ECC_MEMS equality compares of CH_W bits per channel, is
combinational and adds no flop). All are control state with the asynchronous reset
``rst_n``. The channels are independent copies in a generate loop.

Flow control, ordering, errors
------------------------------

The controller has no handshakes of its own: requests are pulses and commands are levels.
Channels never interact. Error events come from the fetcher (descriptor read errors) and the
completion writer (records with a code other than OK, of the read side and of the write
side alike: WR_SLAVE, WR_DECODE and STREAM_FORMAT reach the controller through the S2MM
records, and every code of a copy, read or write, through the MM2MM records), ECC halts from
the units of the protected memories; they take effect in the cycle after the event.
Recovery from every error-halt, an ECC error-halt included: once STATUS.STOPPED reads 1,
software clears ERR_LOG.VALID and IRQ_STATUS.ERR and writes RUN = 1 (or aborts); no core
reset is needed, and the controller keeps nothing of the error. RUN = 1 resumes at the next
descriptor not completed: after a descriptor read error the failing one, which the fetcher
reads again with no new doorbell (:doc:`fetch`, "Rollback and retry"). One exception: after
an ECC halt from the read engine's AR FIFO the channel's open landing slots hold its work,
so it does not become idle in ERROR (STATUS.STOPPED stays 0 and RUN is ignored); ABORT (or
DRAIN) recovers it (:doc:`rd`, SEC-DED ECC).

Drain, halt and abort
---------------------

Halt lets the units finish accepted work (``halt`` high, ``accept`` low); drain makes them
discard (``drain`` high); abort is a drain followed by ``ring_reset``, on which the fetcher
and the completion writer reset the channel's ring state; the other channels are untouched.
STOPPED is entered only after the idle rule, so nothing of the channel is outstanding.

An MM2MM channel takes the same commands; the units apply them to both sides of the copy.
Halt: the sequencer accepts nothing more and the accepted copy descriptors finish (their
reads, packing, writes and records). Drain: the sequencer drops both contexts and the plan
queue, the landing buffer and the copy packer discard the landed copy data, issued reads
and writes complete on the bus and no record is written. Abort: that drain, then
``ring_reset``; the other channels, also those whose bursts share the read return or the
write buffer with the copy, are untouched. The controller needs no copy rule of its own:
the busy vectors of the copy path are in its nine inputs (the top level ORs the busy vector
of the copy packer into ``pack_ctl_busy``; ``wr_ctl_busy`` covers both write aligners,
``lbuf_ctl_busy`` both landing-buffer consumers), so STOPPED is reported only when both
packers, both aligners, the landing buffer and the write engine hold nothing of the
channel.

Busy vector
-----------

The controller holds no work; ``ctl_regs_busy`` reports the OR of the units' vectors.

Assertions
----------

``ut_chan_ctl_chk`` (bound to ``ut_chan_ctl``), per channel: legal state encoding; commands
mutually exclusive and equal to the state decode (``accept`` never with ``drain``);
``ring_reset`` one cycle long, only in the first STOPPED cycle after ABORTING, and present at
every end of an abort; STOPPED entered only after two clear busy cycles in a state held for
at least three cycles; RUNNING entered only on ``run_set``; the error-entry pulse exactly at
the entry into ERROR; ``ctl_regs_stopped`` only in STOPPED or ERROR.

What was run
------------

Private tests (not part of the project's suite), both configurations, assertions on, from
random initial state: the register-port smoke test drove run, halt (with one-cycle idle gaps
between two units' busy bits, which did not stop the channel), drain, abort (one
``ring_reset``, the other channel untouched, a drain during the abort ignored), error-halt
with logging and interrupt, resume from ERROR, continue-on-error and abort from STOPPED. A
random test of the controller alone ran 200,000 cycles per seed (two seeds) with random
requests, busy bits and error events on every channel and compared every channel's state in
every cycle with a behavioral model written from the transitions above; all six states were
visited and no difference or assertion failure occurred.

At the top level, the controller's commands reach the write side in ``s2mm_halt``,
``s2mm_drain``, ``s2mm_abort``, ``s2mm_berr`` (error-halt and resume) and ``s2mm_reset``
(:doc:`../testplan`, section "Write side (S2MM)", item WR-06); those runs were not made for
this page. ``s2mm_halt`` halts a channel in mid-packet (the buffer in progress completes at
the packet's TLAST, with all its bytes written before STOPPED; an accepted buffer without
bytes ends with 0 bytes and EOP = 0), holds a packet sent to the stopped channel at the port
and resumes it into the next buffer after RUN = 1, then halts a channel with no packet in
progress.

ECC error-halt: ``ecc_cpl_xfer`` and ``ecc_cpl_resp`` (both configurations, seed 1) enter
ERROR on an ECC halt from the completion writer with CONT_ON_ERR set, report STOPPED,
and resume with RUN = 1 after the clears (four more records, RUNNING); ``error_resume``,
``err_halt_codes`` and the other error tests listed in :doc:`regs` passed with the same
build. An ECC_UNCORR code from the fetcher, and an ECC halt in HALTING, are not reached by
a test.

Not in this release
-------------------

- No per-channel timeout on HALTING or DRAINING: a unit that never clears its busy bit
  keeps the channel in the waiting state (software can still abort, which waits the same
  way).
