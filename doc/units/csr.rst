cuwb_csr
========

``cuwb_csr`` holds the APB4 register port, the programmed and active
configuration, the system time, the event and interrupt logic, the result
registers and the packet controller. The register map, the reset values and
the configuration checks are those of the interface specification. This
chapter gives the cycle behaviour that the map does not show.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``cuwb_csr``
     - unit top, connects the modules below
   * - ``cuwb_csr_regs``
     - APB4 decode, register storage, system time, events, counters, interrupt, CIR window
   * - ``cuwb_csr_pkt``
     - START judgement, phases, receive window, abort sequence, active configuration
   * - ``cuwb_csr_res``
     - result capture, timestamp sum, result register images
   * - ``cuwb_csr_cfg_check``
     - combinational configuration checks on the programmed set
   * - ``cuwb_csr_pkg``
     - register offsets, reset values and event bit numbers

Register port
-------------

Every transfer is decided in its setup cycle, called S below (``i_psel`` high
and ``i_penable`` low). The read data and PSLVERR are computed from the state
of cycle S and registered, so a read returns what the register held in cycle
S. A register transfer completes in S+1 with ``o_pready`` high. A write to a
read-write or write-one-to-clear register takes effect at the end of S+1 and
is visible from S+2. ``o_prdata``, ``o_pready`` and ``o_pslverr`` are driven
from flops. ``o_pready`` and ``o_irq`` are also gated with ``i_rst_n``, so they
are low in every cycle of reset, including the first.

Reset clears the completion flop and the wait-state count, so a transfer whose
setup cycle came before or inside a reset has no completion pending after it.
An access cycle (``i_psel`` and ``i_penable`` high) outside reset with no
completion pending and no wait state left is completed in the next cycle with
PSLVERR and ``o_prdata`` zero. It writes no register, issues no command and
drives no CIR request, because writes and commands are decided only in a setup
cycle.

Byte strobes select the bytes written on every read-write register, on
``EVENTS`` and on ``CTRL``. A byte whose strobe is low keeps its old value. A
CTRL command acts only when ``i_pstrb[0]`` is set. ``CNT_FALSE_DET``,
``CNT_SFD_TO`` and ``CNT_PRE_LOSS`` are cleared by any write, whatever the
data and strobes. Reads
ignore ``i_pstrb``.

PSLVERR is raised, with ``o_prdata`` zero, for an unmapped address, a write
to a read-only register (including the CIR window) and a CIR window read
while ``STATUS.BUSY`` is set in cycle S. Such transfers complete in S+1 and
have no other effect. A read of ``CTRL`` returns zero without error.

A read of ``SYSTIME_LO`` in cycle S returns bits 31:0 of the system time of
cycle S and copies bits 39:32 of the same value into ``SYSTIME_HI`` at the end
of S. The system time is held as 33 bits of whole chips (bits 39:7). The
counters saturate at 65,535. If a write clears a counter in the cycle in
which its event arrives, the counter reads 1 afterwards.

CIR window
~~~~~~~~~~

A CIR window read that is not refused drives ``o_cir_rd`` in cycle S, with
``en`` high for that cycle only, ``mem`` and ``field`` from ``CIR_SEL`` and
``addr = PAGE*256 + (offset - 0x800)/4``. The owning unit must present the
word on its data input in cycle S+2 (``CIR_RD_LAT`` = 2). The csr registers
it at the end of S+2 and completes the transfer in S+3, so S+1 and S+2 are
the two wait states. The request goes to ``cuwb_sfd`` for ``MEM`` = 0 and to
``cuwb_seg_comb`` for ``MEM`` = 1. A combination that holds no data
(preamble with FIELD 2 or 3, STS with PAGE other than 0) issues no request
and reads zero, with the same two wait states and no error. ``o_cir_rd`` is
decoded from the APB inputs within cycle S and has no flop in the csr.

Packet controller
-----------------

The controller is in one of the phases of ``STATUS.PHASE``. Two further
conditions are kept apart from the phase. Commit is the one cycle after
``i_fp_res.done`` in which the result is written. Abort wait lasts from the
``o_ctrl.abort`` pulse until every unit reports idle. During both, the phase
register holds its value and ``STATUS.BUSY`` stays set. The controller is
running when the phase is not idle and neither commit nor abort wait is in
progress. Unit events are taken only while the controller is running. A
pulse that arrives in any other cycle changes no event, counter, phase or
result.

START
~~~~~

A write to ``CTRL`` with START set is judged in its setup cycle S, in this
order:

#. if ABORT is also set, START is ignored and no event is raised;
#. if the phase is not idle, or ``i_feed_evt.flush_req`` or
   ``i_feed_evt.draining`` is set in cycle S, START_ERR is raised. With FLUSH
   in the same write both flags count as clear;
#. if ``cuwb_csr_cfg_check`` finds the programmed set invalid, CFG_ERR is
   raised;
#. otherwise START is accepted.

An accepted START copies the programmed set into ``o_cfg`` and sets the phase
to acquisition at the end of S. Cycle S+1 is cycle A: ``o_ctrl.arm`` is high,
``o_cfg`` holds the new set, ``STATUS.BUSY`` reads 1 and ``STATUS.RESULT_VALID``
reads 0. START_ERR and CFG_ERR raised in S are visible in ``EVENTS`` from A.
``o_cfg`` keeps its value until the next accepted START. The system time of
cycle A+1 is kept as T0. ``o_ctrl.flush`` is high in S+1 for every CTRL write
with FLUSH set, whatever the state.

Phases
~~~~~~

An input pulse in cycle t that is taken moves the phase at the end of t, so
the new value is read by a transfer whose setup cycle is t+1 or later.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Phase in cycle t
     - Pulse in cycle t
     - Phase in t+1
   * - acquisition (1)
     - ``i_acq_evt.confirm``
     - SFD search (2)
   * - SFD search (2)
     - ``i_sfd_evt.match``
     - STS (3)
   * - SFD search (2)
     - ``i_sfd_evt.timeout`` without ``match``
     - acquisition (1)
   * - STS (3)
     - ``i_comb_res.done``
     - result (4)
   * - result (4)
     - ``i_fp_res.done``
     - result (4), commit in t+1, idle (0) in t+2

A pulse in any other phase moves nothing. Every event pulse raises its event
bit while the controller is running, whatever the phase.

Receive window
~~~~~~~~~~~~~~

With ``RX_TIMEOUT`` = R in the active set and R not zero, the window ends in
cycle E = A + 2 + 256*R. If in cycle E the controller is running in
acquisition or SFD search and ``i_sfd_evt.match`` is low, RX_TIMEOUT is raised
and an abort is requested. An SFD match in E or earlier stops the window.
With R = 0 the window never ends. The count restarts at every accepted START.

Abort sequence
~~~~~~~~~~~~~~

An abort is requested in cycle t by any of these, while the controller is
running:

* a CTRL write with ABORT set whose setup cycle is t;
* ``i_feed_evt.underrun`` in t;
* ``i_fe_evt.adc_gap`` in t;
* the end of the receive window in t.

A request in a cycle in which ``i_fp_res.done`` ends the result phase is
ignored, so the result is kept. Otherwise ``o_ctrl.abort`` is high in t+1,
exactly once, and abort wait begins in t+1. Requests during abort wait, and
ABORT while idle, do nothing. From t+2 on, the first cycle c in which
``i_fe_evt.idle``, ``i_acq_evt.idle``, ``i_sfd_evt.idle``,
``i_feed_evt.idle``, ``i_corr_idle``, ``i_comb_res.idle`` and
``i_fp_res.idle`` are all high ends the abort: in c+1 the phase is idle,
``STATUS.BUSY`` is clear and ABORTED is set. The idle inputs in t+1 are not
looked at, because they still show the state before the pulse. The units
must be idle within 16 cycles of the pulse, so c is at most t+17 and BUSY
is clear at the latest in t+18, 17 cycles after the pulse.

Results
~~~~~~~

Result registers read as zero while ``STATUS.RESULT_VALID`` is clear. That bit
is cleared by an accepted START (from A) and set in the cycle after commit,
together with DONE, so every result register changes in the same cycle. The
fields hold the values that their sources present in the cycle named below,
and they are held until the next commit. Every source and capture strobe is
registered in that cycle and written to the result registers in the next,
because an input port that lands straight in the result registers cannot meet
hold in layout.

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Field
     - Source
     - Sampled in
   * - ``RES_FLAGS.VALID``
     - reads 1 whenever ``RESULT_VALID`` is set
     -
   * - ``NO_FP``, ``INCONSISTENT``
     - ``i_fp_res``
     - ``i_fp_res.done`` cycle
   * - ``NONCOH``, ``RELIABLE``, ``RES_PHASE0`` to 3
     - ``i_comb_res``
     - ``i_comb_res.done`` cycle, in the STS phase
   * - ``GAIN_CHANGED``, ``RES_GAIN``, ``RES_BLANK0`` to 3, ``RES_NBI``
     - ``i_fe_evt``
     - ``i_fp_res.done`` cycle
   * - ``RES_FP``, ``RES_POW``, ``RES_NOISE``
     - ``i_fp_res``
     - ``i_fp_res.done`` cycle
   * - ``RES_FREQ``
     - ``i_acq_evt.freq``
     - the ``i_sfd_evt.match`` cycle that moves the phase to STS
   * - ``RES_TS``
     - T0 + ``i_fp_res.ts_rel``, modulo 2^40
     - ``i_fp_res.done`` cycle

``ts_rel`` is a signed 40-bit value. The sum is formed in commit from the
``ts_rel`` of the done cycle, with bits 39:20 chosen by the carry out of bits
19:0 between two sums formed in parallel. ``RES_FREQ`` bits 31:24, ``RES_GAIN`` bits 7:6 and ``RES_NBI``
bits 31:26 read zero. Because the SFD match ends the SFD search, exactly one
match per packet is taken and ``RES_FREQ`` holds the NCO increment that the
front end applies through the STS.

Events
~~~~~~

All event bits are set at the end of the cycle named below and read as set
from the next cycle. A write-one-to-clear in the same cycle does not clear a
bit being set.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Event
     - Set at the end of
   * - DONE
     - the commit cycle (``i_fp_res.done`` cycle + 1)
   * - RX_TIMEOUT
     - cycle E, when the window ends as above
   * - SFD_TIMEOUT
     - an ``i_sfd_evt.timeout`` cycle with ``i_sfd_evt.loss`` low while running, which also counts ``CNT_SFD_TO``
   * - UNDERRUN
     - an ``i_feed_evt.underrun`` cycle while running
   * - LENGTH
     - an ``i_feed_evt.length_err`` cycle while running
   * - START_ERR, CFG_ERR
     - the setup cycle S of the refused START
   * - ADC_GAP
     - an ``i_fe_evt.adc_gap`` cycle while running
   * - ABORTED
     - cycle c of the abort sequence
   * - PRE_CONFIRM
     - an ``i_acq_evt.confirm`` cycle while running
   * - SFD_MATCH
     - an ``i_sfd_evt.match`` cycle while running
   * - PRE_LOSS
     - an ``i_sfd_evt.timeout`` cycle with ``i_sfd_evt.loss`` high while running, which also counts ``CNT_PRE_LOSS``

``i_acq_evt.false_det`` while running counts ``CNT_FALSE_DET``. ``o_irq`` is
the OR of ``EVENTS & IRQ_EN`` taken from the register outputs, so it follows
a change of either register in the same cycle as a read would.

Same-cycle order
~~~~~~~~~~~~~~~~

When several inputs arrive in one running cycle, the controller applies them
in this order, and a later one is dropped when an earlier one has moved the
state:

#. ``i_fp_res.done`` in the result phase, which starts commit;
#. an abort request, which starts abort wait;
#. the phase moves of the table above.

Event bits and counters follow their own pulses and are not dropped, so an
underrun in the done cycle raises UNDERRUN while the packet still completes.

Inputs from the units
---------------------

``i_feed_evt.flush_req`` and ``i_feed_evt.draining`` are sampled in cycle S,
both for the START judgement and for ``STATUS.FLUSH_REQ`` and
``STATUS.DRAIN``. The feed must raise ``draining`` no later than the cycle in
which it reports idle at the end of a packet, or a START issued just after
the abort can be accepted before the drain shows. Every unit input passes a
flop before it reaches an output of the csr, so the csr closes no
combinational path between units. Fields of the unit streams that this
chapter does not name are not used.

Reset
-----

Reset puts the controller in the idle phase with no commit, abort wait or
pending command, and loads both the programmed set and ``o_cfg`` with the
reset values of the register map. ``EVENTS``, ``IRQ_EN``, the counters,
``CIR_SEL``, ``SYSTIME_HI`` and ``RESULT_VALID`` are cleared, and the system
time is zero in the first cycle after reset. A transfer whose setup cycle is
that first cycle completes normally. A transfer left open by the reset ends
with PSLVERR, as described under Register port.
