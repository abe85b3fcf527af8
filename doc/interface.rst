Interface
=========

The block is one receive chain with one clock. Every port is synchronous to ``clk`` except ``rst_n``. This document specifies what is seen at the ports and registers, so that you can verify the block from it alone.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 332.8 MHz clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset, synchronized inside for deassertion
   * - ``adc_i``
     - in
     - 18
     - Three 6-bit two's-complement in-phase samples, lane ``k`` in bits ``[6k+5:6k]``, lane 0 the earliest
   * - ``adc_q``
     - in
     - 18
     - Quadrature samples, same layout
   * - ``rf_gain``
     - out
     - 5
     - RF gain code, 2 dB per code
   * - ``tb_time``
     - in
     - 40
     - Shared time base, units of 1/64 sample, lane 0 of the same cycle
   * - ``tb_sync``
     - in
     - 1
     - One-cycle pulse marking a load of the time base
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 14
     - APB4 byte address
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - APB4 ready
   * - ``pslverr``
     - out
     - 1
     - APB4 error
   * - ``m_axis_tvalid``
     - out
     - 1
     - AXI4-Stream valid
   * - ``m_axis_tready``
     - in
     - 1
     - AXI4-Stream ready
   * - ``m_axis_tdata``
     - out
     - 32
     - AXI4-Stream data
   * - ``m_axis_tkeep``
     - out
     - 4
     - AXI4-Stream byte enables
   * - ``m_axis_tlast``
     - out
     - 1
     - AXI4-Stream end of packet
   * - ``irq``
     - out
     - 1
     - Level interrupt

ADC samples and time base
-------------------------

The ADC presents three new samples every cycle with no valid signal and no backpressure. ``tb_time`` is the time base of lane 0 of the samples presented in the same cycle, so lane ``k`` was sampled at ``tb_time + 64*k``. The time base advances by 192 every cycle except in a cycle where ``tb_sync`` is high, where it may take any value. A timestamp is valid only when no sync pulse was presented from the first-sample cycle ``F`` to the outcome cycle ``E``, both included (see the sequencer specification, Report).

The RF stage, a testbench model, applies a new ``rf_gain`` code to every sample presented on the ADC pins from ``AGC_TIMING.SETTLE`` cycles after the cycle in which the new code first appears on ``rf_gain``. Gain code ``g`` gives an amplitude gain of ``10^((g - 16)/10)``, that is 2 dB per code with unity gain at code 16.

Reset
-----

While ``rst_n`` is low, and for two cycles after it rises, the block is in reset. During that time ``pready``, ``m_axis_tvalid`` and ``irq`` are low, ``rf_gain`` holds ``AGC_CFG.INIT_GAIN`` at its reset value, ADC samples are dropped, and APB transfers are not accepted (``pready`` stays low, so a transfer started during reset completes after reset with its normal outcome). The block leaves reset at the second rising edge of ``clk`` after ``rst_n`` rises, and a register access whose setup phase starts at that edge completes without wait states. Every register returns to its reset value, every counter to zero, the output FIFO is emptied (a packet in flight is lost without ``m_axis_tlast``), and the receiver is idle. RAM contents are not reset and are never relied on.

APB
---

The APB4 port serves registers and two read windows. Register accesses complete with ``pready`` high in the access phase (no wait states). Window reads insert wait states, ``pready`` low, until the data is available, at most 16 cycles. ``pstrb`` selects the bytes written in a register write, also for the W1P and W1C bits, and a write with ``pstrb`` zero to a writable register changes nothing and gets no error. ``pstrb`` is ignored on a read. ``pprot`` is ignored, so every access is served the same way whatever its privilege, security and instruction bits.

``pslverr`` is raised, with the access otherwise ignored, for:

- an address that is not listed below,
- a write to a read-only register or to a window,
- a window read while the receiver owns the data (see Read windows),
- a window read whose RAM word has an uncorrectable error (the read data is then zero),
- a window read that is not answered within 16 wait states, or that is launched while such an unanswered read of the same window is still outstanding.

A write and a hardware update of the same register in the same cycle are resolved as each register's description says.

Registers
---------

Every register is 32 bits wide. Unlisted bits read as zero and ignore writes. The C header ``sw/trn_rx_regs.h`` gives every offset, reset value and field of this table as ``TRN_RX_<REG>_OFFSET``, ``TRN_RX_<REG>_RESET``, ``TRN_RX_<REG>_<FIELD>_SHIFT`` and ``TRN_RX_<REG>_<FIELD>_MASK``, and the window bases. Access types: RW read/write, RO read-only, W1P write one to pulse (reads as zero), W1C write one to clear.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x544E5201
     - Identification
   * - 0x004
     - ``CTRL``
     - W1P / RW
     - 0x00000000
     - ``ARM`` [0] W1P, ``ABORT`` [1] W1P, ``RELEASE`` [2] W1P, ``AUTO_REARM`` [8] RW, ``CIR_HOLD`` [9] RW
   * - 0x008
     - ``STATUS``
     - RO
     - 0x00000000
     - ``STATE`` [3:0], ``BUSY`` [4], ``CIR_HELD`` [5], ``FIFO_WAIT`` [6], ``WRITER_BUSY`` [7], ``LAST_CODE`` [11:8], ``FIFO_WORDS`` [23:16]
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0x00000000
     - ``REPORT`` [0], ``ERROR`` [1], ``FIFO_WAIT`` [2], ``RAM_CORR`` [3], ``GAIN_STEP`` [4], ``SYNC`` [5]
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     - Same bits as ``IRQ_STATUS``
   * - 0x014
     - ``FRAME``
     - RW
     - 0x0008007F
     - ``L`` [6:0], ``S16`` [8], ``SFD16`` [9], ``STS_BLOCKS`` [21:16], ``PLD_EN`` [24], ``PLD_BURST`` [27:25]
   * - 0x018
     - ``SFD_PATTERN``
     - RW
     - 0x00000000
     - Pattern value ``i`` in bits ``[2i+1:2i]``, 01 is +1, 11 is -1, 00 and 10 are 0
   * - 0x020 - 0x03C
     - ``CODE0`` - ``CODE7``
     - RW
     - 0x00000000
     - Code chip ``j`` in register ``j/16``, bits ``[2(j mod 16)+1 : 2(j mod 16)]``. 01 is +1, 11 is -1, 00 and 10 are 0. Bits [31:30] of ``CODE7`` are not stored and read zero
   * - 0x040
     - ``FE_DC``
     - RW
     - 0x000000A1
     - ``DC_EN`` [0], ``DC_SHIFT`` [7:4]
   * - 0x044
     - ``FE_GAIN``
     - RW
     - 0x00000040
     - ``DGAIN`` [7:0], unsigned, 4 fraction bits
   * - 0x048
     - ``AGC_CFG``
     - RW
     - 0x001001A0
     - ``AGC_EN`` [0], ``WIN_LOG2`` [7:4], ``STEP`` [9:8], ``INIT_GAIN`` [20:16]
   * - 0x04C
     - ``AGC_TARGET``
     - RW
     - 0x0010180C
     - ``TARGET_LO`` [7:0], ``TARGET_HI`` [15:8], ``SAT_MAX`` [27:16]
   * - 0x050
     - ``AGC_TIMING``
     - RW
     - 0x00100190
     - ``HOLDOFF`` [15:0] cycles, ``SETTLE`` [23:16] cycles
   * - 0x054
     - ``NCO_FREQ``
     - RW
     - 0x00000000
     - ``FREQ`` [23:0], signed search frequency word
   * - 0x058
     - ``TRK_CFG``
     - RW
     - 0x00010E21
     - ``TRK_EN`` [0], ``KP_SHIFT`` [7:4], ``KI_SHIFT`` [12:8], ``DRIFT_EN`` [16]
   * - 0x05C
     - ``DRIFT_RATIO``
     - RW
     - 0x00002000
     - ``RATIO`` [15:0], sample rate over carrier frequency, 16 fraction bits
   * - 0x060
     - ``ACQ_CFG``
     - RW
     - 0x0008105A
     - ``MAG_SHIFT`` [3:0], ``LEAK_SHIFT`` [6:4], ``CONFIRM`` [14:12] (passes minus one), ``CFO_SYMBOLS`` [19:16]
   * - 0x064
     - ``ACQ_THRESH``
     - RW
     - 0x00000100
     - ``THR`` [11:0], threshold scale, unsigned, 8 fraction bits
   * - 0x068
     - ``ACQ_TIMEOUT``
     - RW
     - 0x00000000
     - ``TIMEOUT`` [23:0], units of 256 cycles, 0 disables
   * - 0x06C
     - ``RECIP_P``
     - RW
     - 0x00004081
     - ``RECIP`` [17:0], ``round(2^24 / P)``
   * - 0x070
     - ``SFD_CFG``
     - RW
     - 0x0000202C
     - ``TIMEOUT`` [11:0] symbols, ``MISMATCH_MAX`` [15:12]
   * - 0x074
     - ``SFD_THRESH``
     - RW
     - 0x00809080
     - ``PLUS`` [7:0], ``CORR`` [15:8], ``FALSE`` [23:16], each unsigned with 8 fraction bits
   * - 0x078
     - ``FP_CFG``
     - RW
     - 0x00404040
     - ``NOISE_MULT`` [7:0] (4 fraction bits), ``PEAK_FRAC`` [15:8] (8 fraction bits), ``BACK`` [25:16] taps
   * - 0x07C
     - ``FP_NOISE``
     - RW
     - 0x00060100
     - ``OFFSET`` [9:0] taps after the peak, ``LOG2`` [19:16] window length
   * - 0x080
     - ``ANT_DELAY``
     - RW
     - 0x00000000
     - ``DELAY`` [15:0], signed, time base units, added to every timestamp
   * - 0x084
     - ``STS_LIMITS``
     - RW
     - 0x008003E0
     - ``PNR_MIN_S`` [15:0], smallest STS peak-to-noise ratio (8 fraction bits, 0 turns the test off), ``AMP_MIN`` [31:16], smallest ratio of the STS to the preamble first-path amplitude of one pulse (8 fraction bits, 0 turns the test off)
   * - 0x088
     - ``PATH_LIMIT``
     - RW
     - 0x00300080
     - ``LIMIT`` [15:0], largest accepted distance of the STS timestamp before or after the preamble timestamp, time base units, ``MULT`` [23:16], least ratio of the STS CIR at the preamble timestamp to its reference taps that accepts an STS timestamp later than ``LIMIT`` (4 fraction bits, 0 makes every STS timestamp later than ``LIMIT`` a path mismatch)
   * - 0x08C
     - ``FP_QUALITY``
     - RW
     - 0x00000600
     - ``PNR_MIN`` [15:0], unsigned, 8 fraction bits, the least preamble peak-to-noise ratio of a frame, 0 disables
   * - 0x090 - 0x09C
     - ``STS_KEY0`` - ``STS_KEY3``
     - RW
     - 0x00000000
     - Key bytes, byte ``4n`` in bits [31:24] of ``STS_KEYn``
   * - 0x0A0 - 0x0AC
     - ``STS_COUNTER0`` - ``STS_COUNTER3``
     - RW
     - 0x00000000
     - Initial counter, same byte order
   * - 0x0B0
     - ``STS_COMMIT``
     - W1P
     - 0x00000000
     - ``COMMIT`` [0], marks the key and counter as fresh (see STS key and counter)
   * - 0x0B4
     - ``STS_CFG``
     - RW
     - 0x00000001
     - ``TRK_EN`` [0], send the carrier tracking error of every STS block
   * - 0x0B8
     - ``TRK_STEP``
     - RW
     - 0x00030D01
     - ``KP_START`` [3:0], ``KI_START`` [12:8], ``EVENTS`` [19:16] per gear, 0 disables the schedule
   * - 0x0BC
     - ``TRK_LIMIT``
     - RW
     - 0x00000800
     - ``LIMIT`` [15:0], largest frequency correction of the tracking loop, frequency word units
   * - 0x0C0
     - ``CNT_RAM_CORR``
     - RO
     - 0x00000000
     - Corrected CIR RAM errors, saturating
   * - 0x0C4
     - ``CNT_SFD_REJECT``
     - RO
     - 0x00000000
     - Rejected SFD candidates, saturating
   * - 0x0C8
     - ``CNT_GAIN_STEP``
     - RO
     - 0x00000000
     - AGC gain steps, saturating
   * - 0x0CC
     - ``CNT_SAT``
     - RO
     - 0x00000000
     - AGC windows with clipped samples, saturating
   * - 0x0D0
     - ``CNT_REPORTS``
     - RO
     - 0x00000000
     - Reports written to the output FIFO, wrapping
   * - 0x0D4
     - ``PLD_CFG``
     - RW
     - 0x00000031
     - ``TRK_EN`` [0], send the payload carrier tracking events, ``SOFT_SHIFT`` [7:4], soft-bit scale of the payload
   * - 0x0D8
     - ``PLD_STATUS``
     - RO
     - 0x00000000
     - ``LENGTH`` [7:0] payload length octet, ``LENGTH_VALID`` [8] the length octet was decoded, ``DONE`` [9] payload decoded with a matching CRC, ``LENGTH_ERROR`` [10], ``CRC_ERROR`` [11], ``SHIFT`` [20:16] soft-bit shift of the last payload
   * - 0x0E0
     - ``RF_GAIN``
     - RO
     - 0x00000010
     - ``GAIN`` [4:0], the code on ``rf_gain``
   * - 0x0E4
     - ``NCO_STATUS``
     - RO
     - 0x00000000
     - ``FREQ`` [23:0], the current NCO frequency word
   * - 0x0F8
     - ``FP_DRIFT``
     - RO
     - 0x00000000
     - ``DRIFT`` [15:0], signed, drift correction of the last preamble timestamp in time base units
   * - 0x0FC
     - ``STS_STATUS``
     - RO
     - 0x00000000
     - ``FRESH`` [0] key and counter set fresh, ``DONE`` [1] STS CIR final, ``SATURATED`` [2] STS CIR saturated, ``STALE`` [3] the last attempt had no fresh set

The unit specifications give the exact meaning of each configuration field. The reset values suit a 127-chip code with ``S = 4``. The front end lengthens the AGC window to at least ``P`` samples whatever ``WIN_LOG2`` holds, because a shorter window sees a varying share of the sparse pulses and makes the AGC hunt. One rule keeps a configuration usable: the first-path noise window (``FP_NOISE.OFFSET`` plus ``2^LOG2`` taps after the peak) must stay clear of the channel within the ``P`` taps, so for short symbols you must lower ``OFFSET`` and ``LOG2``. A configuration register may be written at any time, and it is sampled by the receiver when an attempt starts, so a write during an attempt takes effect at the next attempt. The sample is taken at the end of the access phase of the arming write, or of the cycle of an automatic re-arm, and a write whose access phase falls in that cycle reaches the next attempt only.

Commands
--------

``ARM`` starts an attempt when the receiver is idle and is ignored otherwise. ``ABORT`` ends the running attempt (see the sequencer specification). ``RELEASE`` releases a held CIR. When ``ARM`` and ``ABORT`` are written in one transfer, the abort acts first and the arm is ignored. When the access phase of an ``ABORT`` write falls in the cycle of a due automatic re-arm, the re-arm is cancelled and no attempt starts.

The samples presented on the ADC pins ``TRN_ARM_LAT`` (8) cycles after the access phase of the write that arms the receiver are the first samples of the attempt. Its time base is reported as the arm time.

STS key and counter
-------------------

The key and counter registers are a shadow set with a fresh flag. Writing ``STS_COMMIT.COMMIT`` marks the set as fresh. Every arm copies the set and the flag for the attempt, and the attempt's polarities come from that copy only, so a write during an attempt never changes the sequence being checked. When the attempt declares its SFD, the flag is cleared, unless ``STS_COMMIT`` was written since the arm (a commit in the cycle of the arm, or in the cycle in which the SFD is declared, counts as later). An attempt that ends before its SFD leaves the flag as it was. An attempt whose copy was not fresh ends in the STS quality error when it reaches the STS, because a sequence that was already used must never be accepted again. ``STS_STATUS.FRESH`` shows the flag.

Report and packet
-----------------

Every attempt ends with exactly one report of 16 words, written to the output FIFO and sent on the AXI4-Stream port as one packet. When the outcome is ``OK`` with ``FRAME.PLD_EN`` set, the payload data octets follow the report in the same packet, packed four to a word with the first octet in ``tdata[7:0]``. Any other outcome sends the report alone, so a length or CRC error carries the length octet in word 15 and no data octets. ``m_axis_tlast`` marks the last word of the packet, and ``m_axis_tkeep`` is all ones except on a last payload word, where it marks the valid octets from bit 0 up. The octets that it leaves out read as zero. A packet is at most 48 words long.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 0
     - [31:24]
     - 0xA5
   * - 0
     - [23:16]
     - Payload data octets that follow the report
   * - 0
     - [15:8]
     - Attempt number, counting from 0 after reset, wrapping
   * - 0
     - [7:4]
     - Sequencer state in which the attempt ended
   * - 0
     - [3:0]
     - Outcome code
   * - 1
     - [0]
     - Preamble timestamp valid
   * - 1
     - [1]
     - Accumulation saturated
   * - 1
     - [2]
     - STS timestamp valid
   * - 1
     - [3]
     - Time base sync seen during the attempt
   * - 1
     - [15:8]
     - Gain steps in the attempt, saturating
   * - 1
     - [23:16]
     - Corrected RAM errors in the attempt, saturating
   * - 1
     - [31:24]
     - Net drift slips applied, signed
   * - 2
     - [31:0]
     - Arm time [31:0]
   * - 3
     - [7:0]
     - Arm time [39:32]
   * - 3
     - [31:8]
     - NCO frequency word loaded by the carrier estimate, signed
   * - 4
     - [31:0]
     - Preamble timestamp [31:0]
   * - 5
     - [7:0]
     - Preamble timestamp [39:32]
   * - 5
     - [25:16]
     - Preamble CIR peak tap
   * - 6
     - [15:0]
     - Preamble first path, tap times 64 plus fraction
   * - 6
     - [31:16]
     - Preamble peak-to-noise ratio, 8 fraction bits, saturating
   * - 7
     - [31:0]
     - Preamble first-path tap, in-phase, sign-extended
   * - 8
     - [31:0]
     - Preamble first-path tap, quadrature, sign-extended
   * - 9
     - [15:0]
     - Preamble first-path amplitude
   * - 9
     - [31:16]
     - Symbols accumulated in the preamble CIR
   * - 10
     - [31:0]
     - STS timestamp [31:0]
   * - 11
     - [7:0]
     - STS timestamp [39:32]
   * - 11
     - [31:16]
     - STS first path, tap times 64 plus fraction
   * - 12
     - [31:0]
     - STS first-path tap, in-phase, sign-extended
   * - 13
     - [31:0]
     - STS first-path tap, quadrature, sign-extended
   * - 14
     - [15:0]
     - NCO phase at the middle STS pulse
   * - 14
     - [31:16]
     - STS peak-to-noise ratio, 8 fraction bits, saturating
   * - 15
     - [15:0]
     - STS first-path amplitude
   * - 15
     - [23:16]
     - Payload length octet

A field that the attempt did not reach reads as zero.

.. list-table::
   :header-rows: 1

   * - Outcome code
     - Name
     - Meaning
   * - 0
     - ``OK``
     - Frame received, timestamps valid as flagged in word 1
   * - 1
     - ``ACQ_TIMEOUT``
     - No detection within ``ACQ_TIMEOUT``, or the candidate under test when it fell due failed
   * - 2
     - ``SFD_TIMEOUT``
     - No SFD within ``SFD_CFG.TIMEOUT`` symbols of coherent start, or no preamble symbol in the first coherent passes
   * - 3
     - ``FALSE_SFD``
     - The symbol after the SFD still looked like preamble
   * - 4
     - ``RAM``
     - Uncorrectable CIR RAM word during the attempt
   * - 5
     - ``STS_QUALITY``
     - STS peak-to-noise or amplitude below ``STS_LIMITS``, or no fresh key and counter
   * - 6
     - ``PATH_MISMATCH``
     - STS first path earlier than the preamble first path by more than ``PATH_LIMIT.LIMIT``, or later by more than ``LIMIT`` with no STS path at the preamble first path
   * - 7
     - ``LENGTH``
     - Payload length octet above 127
   * - 8
     - ``CRC``
     - Payload CRC mismatch
   * - 9
     - ``CIR_HELD``
     - Detection while the last CIR is still held
   * - 10
     - ``ABORTED``
     - Host abort during the attempt
   * - 11
     - ``PRE_QUALITY``
     - Preamble CIR peak-to-noise below ``FP_QUALITY``, so the detection was most likely noise

Read windows
------------

The preamble CIR window at 0x2000 holds 2,048 words: word ``2t`` is the in-phase part of tap ``t`` and word ``2t + 1`` its quadrature part, each a 28-bit signed value sign-extended to 32 bits. The STS CIR window at 0x1000 holds 512 words in the same layout, each part a 20-bit signed value sign-extended to 32 bits. It returns the 256 taps of the last STS window, which a later attempt clears only when it reaches its SFD (see the sequence unit specification). A read of the preamble window returns the committed set of the CIR RAM, which holds the CIR of the last attempt that committed a coherent pass. That CIR is complete only when that attempt reached the end of accumulation, and a later attempt that commits a pass replaces it. Either window is served when the receiver is idle, waiting to re-arm, or holding its CIR, and it gets ``pslverr`` otherwise. A preamble window read of a tap at or above ``P`` of the last attempt returns zero with no wait state. Taps from ``P`` of the attempt that committed the set up to ``P`` of the last attempt are undefined.

The CIR RAM serves its readers in a fixed order: the first-path unit, then the payload unit, then the window. The rescale pass and the accumulation pipeline use the banks before any of them. While the CIR is held, the search of the next attempt runs in the other set and a window read waits for a free bank, which comes at least once in every four cycles. The sequence unit serves its first-path row reads before a window read and serves no read while its window accumulates.

Interrupt
---------

``irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. A bit set by hardware in the same cycle as it is cleared by a write stays set.
