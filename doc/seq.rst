Sequencer, registers and ports
==============================

The sequencer ``trn_seq`` runs the receive attempts of the block. It holds the register file and the configuration that the other units see, arms the chain, decides the outcome of every attempt, and sends one report packet per attempt on the AXI4-Stream port. It also serves the APB port, including the two read windows, and drives the interrupt.

The unit contains these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``trn_seq``
     - Unit top, wiring only
   * - ``trn_seq_apb``
     - APB4 slave, address decode, window reads
   * - ``trn_seq_regs``
     - Register file, commands, counters, interrupt, read multiplexer
   * - ``trn_seq_shadow``
     - Configuration copy loaded at arm, driving the ``cfg_*`` ports
   * - ``trn_seq_fsm``
     - Frame state machine, arm, outcome, report fields
   * - ``trn_seq_writer``
     - Report writer, room check, payload words
   * - ``trn_seq_fifo``
     - Output FIFO and AXI4-Stream master

In this document, cycle ``X+n`` is the ``n``-th cycle after cycle ``X``, and "in cycle X" means the value seen at the inputs or outputs during that cycle. The unit runs on the synchronized reset of the block.

Attempts
--------

An attempt starts when the receiver is armed, either by a write of ``CTRL.ARM`` or by an automatic re-arm, and it ends in one outcome. The outcome is the success code ``TRN_OK`` or one error code of ``trn_defs.vh``. Every attempt produces exactly one report, and the first outcome of an attempt is final.

States
~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - ``IDLE``
     - 0
     - No attempt runs
   * - ``SEARCH``
     - 1
     - Waiting for a detection from the acquisition unit, including the carrier estimate and the preamble test of every candidate
   * - ``CFO``
     - 2
     - The one cycle from ``acq_detect`` to ``acq_cfo_done``, which follows in the next cycle
   * - ``ACCUM``
     - 3
     - Coherent accumulation, waiting for the SFD
   * - ``STS``
     - 4
     - After the SFD. The accumulator finishes the CIR, the first-path unit runs and the sequence unit builds the STS CIR
   * - ``PAYLOAD``
     - 5
     - After ``sts_done`` when ``FRAME.PLD_EN`` is set. The payload unit decodes the payload while the first-path unit finishes the STS run
   * - ``REPORT``
     - 6
     - The cycle after the outcome, in which the report is handed to the writer
   * - ``HOLD``
     - 7
     - No attempt runs and the CIR is held (shown in ``STATUS.STATE`` only)

``SEARCH``, ``CFO``, ``ACCUM``, ``STS`` and ``PAYLOAD`` are the running states. The state register never holds ``HOLD``: ``STATUS.STATE`` reads ``HOLD`` when the state is ``IDLE`` and ``STATUS.CIR_HELD`` is set.

Transitions
~~~~~~~~~~~

Transitions take effect at the end of the cycle in which their condition holds.

.. list-table::
   :header-rows: 1

   * - From
     - Condition
     - To
   * - ``IDLE``
     - Arm (see Arm)
     - ``SEARCH``
   * - ``SEARCH``
     - ``acq_detect`` with the CIR not held, and no outcome in the cycle
     - ``CFO``
   * - ``CFO``
     - ``acq_cfo_done``, and no outcome in the cycle
     - ``ACCUM``
   * - ``ACCUM``
     - ``pac_sfd``, and no outcome in the cycle
     - ``STS``
   * - ``STS``
     - ``sts_done`` in this cycle or earlier in the attempt, with ``cfg_frame_pld_en`` set, and no outcome in the cycle
     - ``PAYLOAD``
   * - running state
     - An outcome (below)
     - ``REPORT``
   * - ``REPORT``
     - Always
     - ``IDLE``

An input event that has no transition in the current state is ignored, except ``pac_done``, whose results are captured in any running state (see Report).

Outcome
~~~~~~~

In each cycle of a running state the sequencer collects these outcome requests:

.. list-table::
   :header-rows: 1

   * - Priority
     - Code
     - Request
   * - 1
     - ``TRN_ERR_ABORTED``
     - A write to ``CTRL`` with ``ABORT`` set completes in this cycle
   * - 2
     - ``TRN_ERR_RAM``
     - ``pac_error`` with ``pac_error_code`` equal to ``TRN_ERR_RAM``
   * - 3
     - ``TRN_ERR_CIR_HELD``
     - ``acq_detect`` in ``SEARCH`` while ``STATUS.CIR_HELD`` is set
   * - 4
     - ``TRN_ERR_ACQ_TIMEOUT``
     - The acquisition timeout (below) in ``SEARCH``
   * - 5
     - ``TRN_ERR_SFD_TIMEOUT``
     - ``pac_error`` with that code
   * - 6
     - ``TRN_ERR_FALSE_SFD``
     - ``pac_error`` with that code
   * - 7
     - ``TRN_ERR_PRE_QUALITY``
     - ``fpt_error`` with that code
   * - 8
     - ``TRN_ERR_STS_QUALITY``
     - ``fpt_error`` with that code
   * - 9
     - ``TRN_ERR_PATH_MISMATCH``
     - ``fpt_error`` with that code
   * - 10
     - ``TRN_ERR_LENGTH``
     - ``pld_error`` with ``pld_error_code`` equal to ``TRN_ERR_LENGTH``
   * - 11
     - ``TRN_ERR_CRC``
     - ``pld_error`` with any other code
   * - 12
     - ``TRN_OK``
     - With ``cfg_frame_pld_en`` clear, in ``STS``, once both ``fpt_done`` and ``sts_done`` have come in this attempt, in either order. With ``cfg_frame_pld_en`` set, in ``PAYLOAD``, once both ``fpt_done`` and ``pld_done`` have come in this attempt, in either order

When one or more requests are present, the one with the smallest priority number is the outcome of the attempt, and that cycle is the outcome cycle ``E``. ``pac_error``, ``pld_error`` and an ``fpt_error`` with ``TRN_ERR_PRE_QUALITY`` are taken in every running state. The STS quality and path mismatch requests are taken in ``STS`` and ``PAYLOAD`` only. ``fpt_done`` and ``sts_done`` count in every running state, and ``pld_done`` in ``STS`` and ``PAYLOAD``. A ``pac_error`` with any other code is taken as ``TRN_ERR_RAM``, and an ``fpt_error`` with a code that the table does not list is taken as ``TRN_ERR_PRE_QUALITY``.

In the outcome cycle the sequencer records the code and the state, and ``seq_stop`` is high in cycle ``E+1``, while the state is ``REPORT``. Every other unit returns to idle within 8 cycles of ``seq_stop``, and the sequencer ignores their events from ``E+1`` until the next ``seq_start``.

Acquisition timeout
~~~~~~~~~~~~~~~~~~~

A 32-bit cycle counter is zero in the ``seq_start`` cycle and advances by one in every later cycle of the attempt, stopping at ``2^32 - 1``. With ``cfg_acq_timeout`` = ``T`` not zero, the timeout falls due in the cycle where the counter equals ``256*T``. The timeout request is present in the first cycle from that one on in which the state is ``SEARCH`` and either ``acq_testing`` is low or ``acq_srch_restart`` is high. A candidate whose ``acq_srch_restart`` came before the cycle in which the timeout falls due can therefore still end in a detection, while a candidate whose ``acq_srch_restart`` comes in that cycle or later ends the attempt. A detection in the cycle of the request loses against the timeout. ``T`` = 0 disables the timeout.

The deferral keeps the timeout from cutting off a candidate found in its last symbols, which with a timeout matched to the preamble length is where a weak preamble crosses. It lasts at most one test, because ``acq_testing`` falls at the latest 91 cycles after the last carrier output of the candidate (see the acquisition specification, Latency and margins).

Arm
---

The receiver can be armed when ``STATUS.BUSY`` is clear. ``BUSY`` is set while the state is not ``IDLE``, while the report writer is busy, while a window read request to the accumulator or the sequence unit is outstanding, and in the launch cycle of a window read. An arm happens in cycle ``A`` when ``BUSY`` is clear in cycle ``A`` and either

- a write to ``CTRL`` with ``ARM`` set and ``ABORT`` clear completes in cycle ``A`` (its access phase), or
- an automatic re-arm is pending and ``CTRL.AUTO_REARM`` is set in cycle ``A``.

A write of ``ARM`` while ``BUSY`` is set, or together with ``ABORT``, is ignored and gives no error. An automatic re-arm is therefore held back while a window read is launched or outstanding, and it follows once that read has been served.

At the end of the arm cycle ``A`` the sequencer

- loads every configuration register into the shadow copy that drives the ``cfg_*`` ports,
- sets ``seq_arm_index`` to ``fe_pin_index + 3 * TRN_ARM_LAT``, taken in cycle ``A``,
- clears the attempt fields of the report and the cycle counter,
- and enters ``SEARCH``.

``seq_start`` is high in cycle ``A+1`` only. Because the writer needs 16 cycles for a report, ``seq_start`` never comes earlier than 18 cycles after the previous ``seq_stop``. ``seq_arm_index`` and the ``cfg_*`` ports hold their values from cycle ``A+1`` until the next arm, so they are stable from ``seq_start`` to ``seq_stop`` and beyond. Because the sample index advances by exactly 3 per cycle, ``seq_arm_index`` is the index of lane 0 of the samples on the ADC pins in cycle ``A + TRN_ARM_LAT``, the first-sample cycle ``F``. The arm time is ``tb_time`` in cycle ``F``.

Re-arm
~~~~~~

A re-arm becomes pending at the end of the outcome cycle when ``CTRL.AUTO_REARM`` is set in that cycle and the outcome is an error other than ``TRN_ERR_ABORTED``. A pending re-arm is cleared when it arms the receiver, by a write of ``CTRL.ABORT``, and in any cycle in which ``CTRL.AUTO_REARM`` is clear. No RAM clear takes place, and the next search uses the set that the accumulator chooses from ``seq_cir_hold``.

With no window read outstanding and room in the output FIFO for the report in cycle ``E+1`` (see Report writer), the re-arm cycle is ``E+18`` and ``seq_start`` follows in ``E+19``. A window read in flight delays the re-arm until its request has been served, by at most 16 cycles. When the FIFO lacks room, the writer waits and the re-arm cycle is 17 cycles after the first cycle ``W`` in which the room is there, so the 64-cycle re-arm holds for every attempt whose packet fits in the FIFO when its report is due.

Abort
~~~~~

A write of ``CTRL.ABORT`` in a running state ends the attempt with ``TRN_ERR_ABORTED`` in its access cycle ``A``. The state is ``REPORT`` in ``A+1`` and ``IDLE`` (or ``HOLD``) from ``A+2``, and every unit is idle by ``A+9``. In ``REPORT``, ``IDLE`` and ``HOLD`` an abort produces no report, and it only cancels a pending re-arm. An abort does not release a held CIR.

CIR hold
--------

``STATUS.CIR_HELD`` is set at the end of the outcome cycle of an attempt in which ``pac_done`` was seen when ``CTRL.CIR_HOLD`` is set in the outcome cycle. It is cleared by a write of ``CTRL.RELEASE``, and a set in the same cycle as a release wins. ``seq_cir_hold`` is ``STATUS.CIR_HELD``, and it can fall during an attempt when the host releases the CIR. Clearing ``CTRL.CIR_HOLD`` does not release a held CIR.

While the CIR is held, arm and re-arm work as usual, and a detection ends the attempt with ``TRN_ERR_CIR_HELD`` in ``SEARCH``. A release during ``SEARCH`` lets a later detection proceed.

Report
------

The report words and their fields are listed in the interface specification (Report and packet). The sequencer fills them by these rules. Every field except the attempt number is cleared at the arm, so a field whose source was not reached reads zero. ``E`` is the outcome cycle and ``F`` the first-sample cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - Word 0 payload octets
     - The length octet (word 15) when the outcome is ``TRN_OK`` and ``cfg_frame_pld_en`` is set, else 0
   * - Word 0 attempt number
     - Number of reports written since reset, modulo 256, before this one. The first attempt after reset reports 0
   * - Word 0 state
     - The state in cycle ``E``
   * - Word 0 outcome
     - The outcome code
   * - Word 1 bit 0
     - Outcome ``TRN_OK`` and no ``tb_sync`` in the cycles ``F`` to ``E``, both included
   * - Word 1 bit 1
     - ``pac_saturated`` in cycle ``E``
   * - Word 1 bit 2
     - The same as bit 0
   * - Word 1 bit 3
     - ``tb_sync`` high in at least one cycle from ``F`` to ``E``
   * - Word 1 gain steps
     - ``fe_gain_step`` pulses from the ``seq_start`` cycle to ``E``, both included, saturating at 255
   * - Word 1 corrected errors
     - ``pac_corrected`` pulses in the same cycles, saturating at 255
   * - Word 1 slips
     - ``pac_slips`` in cycle ``E``
   * - Words 2 and 3 arm time
     - ``tb_time`` in cycle ``F``, or zero when ``E`` is earlier than ``F``
   * - Word 3 NCO word
     - ``acq_cfo_freq`` at ``acq_cfo_done``, zero if the attempt ended before
   * - Word 5 peak tap
     - ``pac_peak_tap`` in the cycle of ``pac_done``
   * - Word 9 symbols
     - ``pac_symbols`` in the cycle of ``pac_done``
   * - Words 4 to 9, first-path fields
     - ``fpt_ts``, ``fpt_fp``, ``fpt_pnr``, ``fpt_tap_i``, ``fpt_tap_q`` and ``fpt_amp`` in cycle ``E`` when the outcome is ``TRN_OK``, ``TRN_ERR_STS_QUALITY``, ``TRN_ERR_PATH_MISMATCH``, ``TRN_ERR_LENGTH`` or ``TRN_ERR_CRC``, else zero. The taps are sign-extended from 28 bits
   * - Words 10 to 15, STS fields
     - ``fpt_sts_ts``, ``fpt_sts_fp``, ``fpt_sts_tap_i``, ``fpt_sts_tap_q``, ``fpt_mid_phase``, ``fpt_sts_pnr`` and ``fpt_sts_amp`` in cycle ``E`` for the same outcomes, else zero. The taps are sign-extended from 20 bits
   * - Word 15 length octet
     - ``pld_length`` at the last ``pld_length_valid`` of the attempt up to and including ``E``, when the outcome is ``TRN_OK``, ``TRN_ERR_LENGTH`` or ``TRN_ERR_CRC``, else zero

The ``pac_done`` fields are captured at every ``pac_done`` pulse in a running state up to and including cycle ``E``.

Report writer
-------------

The writer takes the report in cycle ``E+1``. A packet holds the 16 report words and ``ceil(n/4)`` payload words, where ``n`` is the payload octet count of word 0, so it is 16 words long after every outcome except ``TRN_OK`` with a payload, and at most 48 words long. In ``E+1`` the writer compares the size of this packet with the free space of the output FIFO, ``96 - STATUS.FIFO_WORDS``. No other room check is made, and the writer is the only place where the sequencer waits.

- With room, it writes word 0 in ``E+2`` and one word per cycle up to the last word of the packet in ``E+1+size``.
- Without room, it waits with ``STATUS.FIFO_WAIT`` set and sets ``IRQ_STATUS.FIFO_WAIT`` at the end of ``E+1``. It checks the room for the same size again in every cycle, and from the first cycle ``W`` with room it writes word 0 in ``W+1`` and the last word in ``W+size``.

Payload word ``k`` (``k`` from 0) carries octets ``4k`` to ``4k+3`` of the payload buffer, the first in bits [7:0]. The writer reads it through ``seq_pld_rd_addr`` = ``k`` in the cycle in which it writes packet word ``15+k``, and writes ``pld_rd_data`` of the next cycle as packet word ``16+k``. ``seq_pld_rd_addr`` is zero whenever the writer is not writing a packet. The payload unit keeps its buffer from ``pld_done`` until the next ``seq_start``, and ``STATUS.BUSY`` holds that ``seq_start`` back until the last payload word has been written, so the buffer never changes under the writer. On the last payload word, octets ``n`` and above read zero and their ``m_axis_tkeep`` bits are low.

``STATUS.WRITER_BUSY`` is set from ``E+2`` until the cycle in which the last word is written. At the end of that cycle ``STATUS.LAST_CODE`` takes the outcome code, ``CNT_REPORTS`` and the attempt number advance, and ``IRQ_STATUS.REPORT`` is set, together with ``IRQ_STATUS.ERROR`` when the code is not ``TRN_OK``. Only the writer waits for the FIFO. The state machine is idle from ``E+2``, and the arm rule keeps the next attempt from ending before the writer is free.

Output FIFO
~~~~~~~~~~~

The FIFO holds 96 words, two of the longest packets. It is made of flops behind one output register, and ``STATUS.FIFO_WORDS`` counts every word written and not yet accepted on the stream, including the one in the output register. ``m_axis_tvalid``, ``m_axis_tdata``, ``m_axis_tkeep`` and ``m_axis_tlast`` come straight from the output register, so ``m_axis_tready`` reaches them only through a register. A word is accepted in a cycle where ``m_axis_tvalid`` and ``m_axis_tready`` are both high. Words leave in the order written, at one per cycle while ``m_axis_tready`` stays high. ``m_axis_tkeep`` is 0xF on every word except the last payload word, where it has bits 0 to ``(n-1) mod 4`` set. ``m_axis_tlast`` is high on the last word of the packet, which is word 15 when ``n`` is zero.

APB
---

A transfer is launched in the first cycle in which ``psel`` is high and the previous transfer has completed. Normally that is the setup phase. A transfer whose setup phase fell in reset is launched in its first access cycle after reset and completes one cycle later, with one wait state.

A register transfer completes in the cycle after its launch, which is the access phase for a normal transfer, so it has no wait state. Read data is the register value in the launch cycle. A write takes effect at the end of the access cycle in which ``pready`` is high. ``pstrb`` bit ``b`` enables byte ``b`` of the write, for W1P and W1C bits as well. The address bits ``paddr[1:0]`` are ignored.

.. list-table::
   :header-rows: 1

   * - Address range
     - Access
     - Result
   * - Listed register
     - read, or write of a RW, W1P or W1C register
     - Served, no error
   * - Listed read-only register
     - write
     - ``pslverr``, nothing changes
   * - 0x000 to 0x0FF, not listed
     - any
     - ``pslverr``, read data zero
   * - 0x100 to 0x0FFF and 0x1800 to 0x1FFF
     - any
     - ``pslverr``, read data zero
   * - 0x1000 to 0x17FF, STS window
     - read
     - See Window reads
   * - 0x2000 to 0x3FFF, preamble window
     - read
     - See Window reads
   * - Either window
     - write
     - ``pslverr``, no wait state

``pslverr`` and ``prdata`` are zero in every cycle in which ``pready`` is low. ``prdata`` is zero on an error.

Window reads
~~~~~~~~~~~~

The preamble window serves word ``w`` = ``(paddr - 0x2000) >> 2``, the in-phase part of tap ``t = w >> 1`` when ``w`` is even and its quadrature part when odd. The windows are served when no attempt is running (state ``IDLE`` or ``REPORT``) or when ``STATUS.CIR_HELD`` is set, both taken in the launch cycle. Otherwise the read ends with ``pslverr`` in the cycle after launch.

A served read of a tap ``t`` at or above ``P = 2 * L * S`` of the shadow configuration (the configuration of the last arm, or the register reset values before the first arm) returns zero with no error and no wait state. For ``t`` below ``P`` the sequencer raises ``seq_win_req`` with ``seq_win_tap`` = ``t`` from the cycle after launch and holds it until ``pac_win_valid``. ``pac_win_data`` holds the tap, the in-phase part in bits [27:0] and the quadrature part in bits [55:28]. The transfer completes in the cycle after ``pac_win_valid`` with the chosen part sign-extended to 32 bits, or with ``pslverr`` and zero data when ``pac_win_error`` is high.

The STS window serves word ``w`` = ``(paddr - 0x1000) >> 2`` in the same layout, for every tap ``t`` from 0 to 255. The sequencer raises ``seq_sts_win_req`` with ``seq_sts_win_tap`` = ``t`` from the cycle after launch and holds it until ``sts_win_valid``. ``sts_win_data`` holds the in-phase part in bits [19:0] and the quadrature part in bits [39:20], and the transfer completes in the cycle after ``sts_win_valid`` with the chosen part sign-extended to 32 bits. The STS window has no error flag.

A read completes after at most 16 wait states. When ``pac_win_valid`` has not come by the 16th cycle after launch, the transfer completes in the 17th with ``pslverr`` and zero data. The request then stays raised until its ``pac_win_valid``, whose data is dropped, and a window read launched while it is outstanding gets ``pslverr`` in the cycle after launch. A ``pac_win_valid`` with no request outstanding is ignored. The same rules hold for the STS window with ``sts_win_valid``.

The time-out and the relaunch error cannot be reached from the ports while the accumulator and the sequence unit keep their read latencies, because both answer within 6 cycles of the request, so a window read completes after at most 7 wait states and its request has fallen before the next transfer can launch. ``make formal`` proves this for every input sequence (``trn_seq``, see the verification specification). The logic stays in the RTL as a guard, so that a unit that stops answering, through a fault or a later change of its arbitration, ends the transfer with ``pslverr`` instead of hanging the APB bus and the re-arm behind it.

Registers
---------

The register map, access types and reset values are those of the interface specification. This section adds the sequencer's own rules.

.. list-table::
   :header-rows: 1

   * - Register
     - Rule
   * - ``CTRL``
     - ``ARM``, ``ABORT`` and ``RELEASE`` act in the access cycle and read zero. ``AUTO_REARM`` and ``CIR_HOLD`` are plain RW bits, used as they are in each cycle
   * - ``STATUS``
     - ``STATE`` as above. ``BUSY`` as in Arm. ``CIR_HELD`` as in CIR hold. ``FIFO_WAIT`` while the writer waits for room. ``WRITER_BUSY`` from the hand-off to the last word. ``LAST_CODE`` as in Report writer. ``FIFO_WORDS`` as in Output FIFO
   * - ``IRQ_STATUS``
     - Each bit is set by its event and cleared by writing one. An event in the same cycle as the clear leaves the bit set
   * - ``CNT_*``
     - Count one per event, 32 bits. All but ``CNT_REPORTS`` stop at ``2^32 - 1``. ``CNT_REPORTS`` wraps
   * - ``STS_LIMITS``, ``PATH_LIMIT``
     - RW storage, copied to ``cfg_sts_pnr_min``, ``cfg_sts_amp_min``, ``cfg_path_limit`` and ``cfg_path_mult`` at every arm
   * - ``STS_KEY*``, ``STS_COUNTER*``
     - 32-bit RW storage, copied to ``cfg_sts_key`` and ``cfg_sts_counter`` at every arm
   * - ``STS_COMMIT``
     - Reads zero. Writing one to ``COMMIT`` sets the fresh flag (see the sequence unit specification, Key and counter)
   * - ``STS_CFG``
     - Copied to ``cfg_sts_trk_en`` at every arm
   * - ``STS_STATUS``
     - ``FRESH`` is the fresh flag. ``DONE`` is set by ``sts_done`` and cleared by ``pac_sfd``. ``SATURATED`` and ``STALE`` are ``sts_saturated`` and ``sts_stale``
   * - ``RF_GAIN``, ``NCO_STATUS``
     - ``rf_gain`` and ``fe_freq`` in the launch cycle
   * - ``PLD_CFG``
     - RW storage, copied to ``cfg_pld_trk_en`` and ``cfg_pld_soft_shift`` at every arm
   * - ``PLD_STATUS``
     - ``pld_status`` in the launch cycle

.. list-table:: Interrupt events
   :header-rows: 1

   * - Bit
     - Set at the end of the cycle in which
   * - ``REPORT``
     - The writer writes the last word of a packet
   * - ``ERROR``
     - The same, for a packet whose code is not ``TRN_OK``
   * - ``FIFO_WAIT``
     - The writer finds no room at the hand-off
   * - ``RAM_CORR``
     - ``pac_corrected`` is high
   * - ``GAIN_STEP``
     - ``fe_gain_step`` is high
   * - ``SYNC``
     - ``tb_sync`` is high

The counters count ``pac_corrected`` (``CNT_RAM_CORR``), ``pac_reject`` (``CNT_SFD_REJECT``), ``fe_gain_step`` (``CNT_GAIN_STEP``), ``fe_sat_window`` (``CNT_SAT``) and packets written (``CNT_REPORTS``, at the same time as ``IRQ_STATUS.REPORT``). ``irq`` is high in every cycle in which a bit of ``IRQ_STATUS & IRQ_ENABLE`` is set.

Configuration ports
~~~~~~~~~~~~~~~~~~~

Each ``cfg_*`` port is its register field in the shadow copy. The code ports collect the ``CODE`` registers, so ``cfg_code[2j+1:2j]`` is code chip ``j`` and bits [31:30] of ``CODE7`` are not stored. The shadow is loaded from the register reset values at reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Field
   * - ``cfg_code``
     - 254
     - ``CODE0`` to ``CODE7``
   * - ``cfg_frame_l``, ``cfg_frame_s16``, ``cfg_frame_sfd16``, ``cfg_frame_sts_blocks``, ``cfg_frame_pld_en``, ``cfg_frame_pld_burst``
     - 7, 1, 1, 6, 1, 3
     - ``FRAME``
   * - ``cfg_sfd_pattern``
     - 32
     - ``SFD_PATTERN``
   * - ``cfg_fe_dc_en``, ``cfg_fe_dc_shift``
     - 1, 4
     - ``FE_DC``
   * - ``cfg_fe_dgain``
     - 8
     - ``FE_GAIN``
   * - ``cfg_agc_en``, ``cfg_agc_win_log2``, ``cfg_agc_step``, ``cfg_agc_init_gain``
     - 1, 4, 2, 5
     - ``AGC_CFG``
   * - ``cfg_agc_target_lo``, ``cfg_agc_target_hi``, ``cfg_agc_sat_max``
     - 8, 8, 12
     - ``AGC_TARGET``
   * - ``cfg_agc_holdoff``, ``cfg_agc_settle``
     - 16, 8
     - ``AGC_TIMING``
   * - ``cfg_nco_freq``
     - 24
     - ``NCO_FREQ``
   * - ``cfg_trk_en``, ``cfg_trk_kp_shift``, ``cfg_trk_ki_shift``, ``cfg_trk_drift_en``
     - 1, 4, 5, 1
     - ``TRK_CFG``
   * - ``cfg_drift_ratio``
     - 16
     - ``DRIFT_RATIO``
   * - ``cfg_acq_mag_shift``, ``cfg_acq_leak_shift``, ``cfg_acq_confirm``, ``cfg_acq_cfo_symbols``
     - 4, 3, 3, 4
     - ``ACQ_CFG``
   * - ``cfg_acq_thr``
     - 12
     - ``ACQ_THRESH``
   * - ``cfg_acq_timeout``
     - 24
     - ``ACQ_TIMEOUT``
   * - ``cfg_recip_p``
     - 18
     - ``RECIP_P``
   * - ``cfg_sfd_timeout``, ``cfg_sfd_mismatch_max``
     - 12, 4
     - ``SFD_CFG``
   * - ``cfg_sfd_plus``, ``cfg_sfd_corr``, ``cfg_sfd_false``
     - 8, 8, 8
     - ``SFD_THRESH``
   * - ``cfg_fp_noise_mult``, ``cfg_fp_peak_frac``, ``cfg_fp_back``
     - 8, 8, 10
     - ``FP_CFG``
   * - ``cfg_fp_noise_offset``, ``cfg_fp_noise_log2``
     - 10, 4
     - ``FP_NOISE``
   * - ``cfg_ant_delay``
     - 16
     - ``ANT_DELAY``
   * - ``cfg_fp_pnr_min``
     - 16
     - ``FP_QUALITY``
   * - ``cfg_trk_kp_start``, ``cfg_trk_ki_start``, ``cfg_trk_events``
     - 4, 5, 4
     - ``TRK_STEP``
   * - ``cfg_trk_limit``
     - 16
     - ``TRK_LIMIT``
   * - ``cfg_sts_pnr_min``, ``cfg_sts_amp_min``
     - 16, 16
     - ``STS_LIMITS``
   * - ``cfg_path_limit``, ``cfg_path_mult``
     - 16, 8
     - ``PATH_LIMIT``
   * - ``cfg_pld_trk_en``, ``cfg_pld_soft_shift``
     - 1, 4
     - ``PLD_CFG``

Unit ports
----------

Besides the configuration ports, the unit has the APB and AXI4-Stream ports and ``irq`` of the interface specification, and these:

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1 each
     - Clock and synchronized reset
   * - ``tb_time``, ``tb_sync``
     - in
     - 40, 1
     - Time base pins, for the arm time and the sync flags
   * - ``rf_gain``
     - in
     - 5
     - Gain code of the front end, for ``RF_GAIN``
   * - ``fe_pin_index``, ``fe_freq``, ``fe_gain_step``, ``fe_sat_window``
     - in
     - 32, 24, 1, 1
     - From the front end
   * - ``acq_detect``, ``acq_cfo_done``, ``acq_cfo_freq``, ``acq_testing``, ``acq_srch_restart``
     - in
     - 1, 1, 24, 1, 1
     - From the acquisition unit
   * - ``pac_sfd``, ``pac_done``, ``pac_error``, ``pac_error_code``, ``pac_peak_tap``, ``pac_symbols``, ``pac_saturated``, ``pac_slips``, ``pac_corrected``, ``pac_reject``
     - in
     - 1, 1, 1, 4, 10, 16, 1, 8, 1, 1
     - From the accumulator
   * - ``pac_win_valid``, ``pac_win_data``, ``pac_win_error``
     - in
     - 1, 56, 1
     - Window read data
   * - ``fpt_done``, ``fpt_ts``, ``fpt_fp``, ``fpt_pnr``, ``fpt_tap_i``, ``fpt_tap_q``, ``fpt_amp``
     - in
     - 1, 40, 16, 16, 28, 28, 16
     - From the first-path unit
   * - ``fpt_error``, ``fpt_error_code``, ``fpt_drift``
     - in
     - 1, 4, 16
     - Quality error of the first-path unit, and the drift correction read in ``FP_DRIFT``
   * - ``seq_start``, ``seq_arm_index``, ``seq_stop``
     - out
     - 1, 32, 1
     - Attempt control
   * - ``seq_cir_hold``
     - out
     - 1
     - CIR held
   * - ``seq_win_req``, ``seq_win_tap``
     - out
     - 1, 10
     - Window read request
   * - ``sts_key_used``, ``sts_done``, ``sts_saturated``, ``sts_stale``
     - in
     - 1 each
     - From the sequence unit
   * - ``seq_sts_win_req``, ``seq_sts_win_tap``, ``sts_win_valid``, ``sts_win_data``
     - out, out, in, in
     - 1, 8, 1, 40
     - STS window read request and data
   * - ``cfg_sts_key``, ``cfg_sts_counter``, ``cfg_sts_fresh``, ``cfg_sts_trk_en``
     - out
     - 128, 128, 1, 1
     - Key and counter copy with its fresh flag, and ``STS_CFG.TRK_EN``, taken at arm
   * - ``pld_length_valid``, ``pld_length``
     - in
     - 1, 8
     - The payload length octet has been decoded
   * - ``pld_done``, ``pld_error``, ``pld_error_code``
     - in
     - 1, 1, 4
     - Payload decoded with its CRC matched, or ended with the length or CRC error
   * - ``seq_pld_rd_addr``, ``pld_rd_data``
     - out, in
     - 5, 32
     - Payload buffer read, data the cycle after the address
   * - ``pld_status``
     - in
     - 32
     - The value of ``PLD_STATUS``

The sequencer does not take ``acq_peak_index``, ``pac_sfd_index``, ``pac_sfd_time`` or ``pac_slip_pending``.

Reset
-----

While the synchronized reset is low, ``pready``, ``pslverr``, ``m_axis_tvalid``, ``seq_start``, ``seq_stop``, ``seq_win_req`` and ``irq`` are low, every register holds its reset value, the FIFO is empty and the state is ``IDLE``. The first cycle after reset can launch an APB transfer.

Requests that meet
------------------

These requests can fall in one cycle. The outcome of each pair is fixed.

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - A write of ``CTRL.ARM`` and a due automatic re-arm
     - One arm
   * - A write of ``CTRL.ARM`` with ``ABORT``
     - The abort acts and the arm is ignored
   * - A write of ``CTRL.ABORT`` and a due automatic re-arm
     - The re-arm is cancelled and no attempt starts
   * - A write of ``CTRL.ABORT`` and an outcome request of a unit
     - ``TRN_ERR_ABORTED``, by priority
   * - Two outcome requests
     - The one with the smaller priority number
   * - A write of ``CTRL.RELEASE`` and a detection while the CIR is held
     - ``TRN_ERR_CIR_HELD``, because the release takes effect at the end of the cycle
   * - A write of ``CTRL.RELEASE`` and an outcome that holds the CIR
     - The CIR stays held
   * - A write of ``CTRL.CIR_HOLD`` or ``CTRL.AUTO_REARM`` in the outcome cycle
     - The outcome uses the value before the write
   * - A write of a configuration register in the arm cycle
     - The attempt uses the value before the write
   * - A write of ``STS_COMMIT`` in the arm cycle or in the cycle of ``sts_key_used`` (the SFD)
     - The fresh flag stays set, as the interface specification states
   * - A write of one to an ``IRQ_STATUS`` bit and its event
     - The bit stays set
   * - A launched window read and a due automatic re-arm
     - The re-arm waits until the read has been served
   * - A word written to the output FIFO and a word accepted on the stream
     - Both take place, and ``STATUS.FIFO_WORDS`` is unchanged
   * - A window read and a read of the first-path, payload or rescale logic at the CIR RAM
     - The accumulator serves its own reads first, and the window read waits at most 16 cycles before it ends with ``pslverr``

Special cases
-------------

- An outcome request in a cycle where the state is ``IDLE`` or ``REPORT`` is ignored.
- When the attempt ends in the first-sample cycle ``F`` or later, the arm time is reported. When it ends earlier (only an abort can), the arm time and the sync flag read zero.
- A ``pac_done`` and an error in the same cycle capture the ``pac_done`` fields, and the error is the outcome.
- An ``fpt_done``, ``sts_done`` or ``pld_done`` in the same cycle as an error request loses, and the first-path fields read zero.
- A ``pld_length_valid`` in the outcome cycle is captured, so a length error in the same cycle reports that octet.
- With ``cfg_frame_pld_en`` set, a ``TRN_OK`` outcome never comes in ``STS``, and an attempt whose payload unit never answers ends only by abort or by an error of another unit.
- An attempt that ends with ``TRN_ERR_PRE_QUALITY`` reports ``fpt_pnr`` in word 6, so that you can see how far the CIR was below ``FP_QUALITY``. Its other first-path fields read zero.
- ``RELEASE`` in ``HOLD`` makes the state read ``IDLE`` from the next cycle.

Assertions
----------

The checker ``trn_seq_checker`` (``dv/checkers``) is bound to ``trn_seq`` in every top-level run. Its concurrent assertions state the rules above that a report comparison alone would miss.

.. list-table::
   :header-rows: 1

   * - Group
     - Properties
   * - Reset
     - ``pready``, ``m_axis_tvalid``, ``irq`` and ``seq_start`` are low in reset
   * - APB
     - ``pready`` only in an access phase and for one cycle, ``pslverr`` only with ``pready``, ``prdata`` zero while ``pready`` is low, at most 16 wait states, and the host holds its address and data through the wait states
   * - AXI4-Stream
     - A word is held until it is accepted, ``m_axis_tkeep`` is 0xF except on a last word, where it is 0x1, 0x3, 0x7 or 0xF
   * - Output FIFO
     - ``STATUS.FIFO_WORDS`` equals the words written minus the words accepted, never exceeds 96, no word is written into a full FIFO, and every word accepted is the oldest word written and not yet accepted
   * - Room check
     - The writer does not wait when the FIFO has room for its packet at the hand-off, it leaves the wait in the cycle after room appears, and a packet is at most 48 words
   * - Payload
     - ``PAYLOAD`` is entered only with ``cfg_frame_pld_en`` set, a successful payload has at most 127 octets, octets follow only a ``TRN_OK`` report, and ``seq_pld_rd_addr`` is zero while the writer is idle
   * - Attempts
     - ``seq_start`` and ``seq_stop`` are single pulses, ``seq_start`` comes from ``IDLE`` with the writer free and at least 8 cycles after ``seq_stop``, every outcome is followed by one ``REPORT`` cycle and one packet, at most one attempt is open, the configuration ports and ``seq_arm_index`` hold through the attempt, and the first-sample cycle sees ``seq_arm_index`` on the pins
   * - Recovery
     - An error re-arms within 64 cycles of its outcome unless the writer waited for room or a window read held the arm back, and an abort reaches ``IDLE`` within 16 cycles
   * - Windows and interrupt
     - A window request holds its tap until it is served, and ``irq`` equals the OR of the enabled ``IRQ_STATUS`` bits

The checker ``trn_seq_proof_checker`` is bound to ``trn_seq`` in the same way. It holds the concurrent form of the properties that ``make formal`` proves on the whole unit: one report per attempt, the re-arm bounds, the APB wait states, the unused window guards, and the window and hold ownership rules (see the verification specification, Formal proofs).
