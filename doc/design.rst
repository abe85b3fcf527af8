Design
======

Trnava-UWB is one receive chain of an impulse-radio UWB ranging receiver. It runs on one clock, ``clk`` at 332.8 MHz, and takes three complex samples per cycle. Everything from the ADC pins to the CIR RAM is a fixed-latency stream that never stalls. The sequencer arms the chain, collects the results of the units and sends one report per receive attempt.

.. code-block:: text

    adc --> trn_fe --derotated lanes--> trn_acq --matched filter--> trn_pac --> CIR RAM (8 banks)
    rf_gain <--  ^ NCO load, tracking     |  detection, carrier estimate   |  SFD, CIR done
                 +------------------------+--------------------------------+
                                                                           v
                                 APB <--> trn_seq <-- trn_fpt <-- CIR read port
                                            |
                                            +--> AXI4-Stream, irq

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Specification
   * - Front end
     - ``trn_fe``
     - :doc:`fe`
   * - Acquisition
     - ``trn_acq``
     - :doc:`acq`
   * - Preamble accumulator and SFD
     - ``trn_pac``
     - :doc:`pac`
   * - Sequence unit
     - ``trn_sts``
     - :doc:`sts`
   * - First path and timestamp
     - ``trn_fpt``
     - :doc:`fpt`
   * - Payload
     - ``trn_pld``
     - :doc:`pld`
   * - Sequencer, registers and ports
     - ``trn_seq``
     - :doc:`seq`
   * - Common cells
     - ``trn_rst_sync``, ``trn_clk_gate``, RAM wrappers, SEC-DED, ``trn_slip_track``
     - :doc:`common`

Sample index
------------

Every sample has a 32-bit sample index ``n``. The samples presented on the ADC pins in the first cycle after the synchronized reset get indices 0, 1 and 2 (lanes 0 to 2), and every later cycle adds 3. The index wraps, and every comparison of two indices uses their difference as a signed 32-bit number. Each stream between units carries the index of its lane 0, and lane ``k`` has that index plus ``k``.

Every decision that shapes the CIR is tied to a sample index, never to a cycle. A rule that takes effect "from sample ``n``" applies to every sample whose index is ``n`` or later, wherever ``n`` falls within a cycle. This is what makes a one-sample delay of the input move every timestamp by exactly 64 while the AGC holds its gain. With the AGC on, a gain step meets a delayed frame one sample earlier, which can change the carrier word, the erased passes and the tracking updates and move a timestamp by one unit more or less.

The matched filter output with index ``n`` is the output whose newest input sample has index ``n``. A pulse that arrives centred on sample ``m`` at the last code chip of a symbol therefore gives a matched filter peak at index ``m``. Because timestamps are computed from the time base captured beside a sample, the pipeline latency of the block does not enter them.

Attempt
-------

An attempt starts with ``seq_start``, which carries ``seq_arm_index``, the index of the first sample of the attempt (see Commands in :doc:`interface`). Every unit clears its attempt state on ``seq_start`` and acts only on samples from ``seq_arm_index`` on. ``seq_stop`` ends the attempt in every unit, which then returns to idle within 8 cycles and ignores its inputs until the next ``seq_start``. The configuration fields are held stable by the sequencer from ``seq_start`` to ``seq_stop``.

The attempt goes through these steps. The unit specifications give each exact rule.

1. Search. The front end runs the AGC and derotates with ``NCO_FREQ``. The accumulator keeps leaky sums of the matched filter magnitude in one RAM set, passes of ``P`` outputs starting at matched filter index ``seq_arm_index + P``. The acquisition unit tests them and declares a detection with a peak index.
2. Carrier estimate. The acquisition unit estimates the carrier offset over ``CFO_SYMBOLS`` symbols at the peak, loads the NCO with phase zero at a sample index derived from the peak, and starts coherent accumulation at an origin ``P/4`` before a later repetition of the peak.
3. Accumulation. The accumulator adds passes coherently, commits or discards each one, feeds the tracking loop and the AGC freeze, and detects the SFD. It checks that the pass after the SFD is not preamble, applies any pending gain scale, and then declares the CIR done.
4. STS and first path. From the SFD the sequence unit places its 256-tap window on the preamble peak path and correlates the STS with the polarities of its AES core, while the first-path unit reads the preamble CIR, finds its first path and forms the preamble timestamp. When the STS CIR is final (``sts_done``), the first-path unit runs on it, forms the STS timestamp and cross-checks the two first paths.
5. Payload. With ``FRAME.PLD_EN`` set the sequencer moves to its payload state at ``sts_done``. The payload unit has taken its finger weights from the preamble CIR during the STS, and it now combines the payload pulses into soft bits, decodes them, checks the length octet and the CRC, and stores the data octets in its buffer.
6. Outcome. The attempt succeeds once the first path and the STS CIR are done, and the payload too when it is enabled. The first error of any unit ends the attempt earlier, and a fixed priority picks one code when errors meet in a cycle (see :doc:`seq`).
7. Report. The sequencer writes one report packet to its output FIFO, followed by the payload octets read from the payload buffer when a payload was received. With ``CTRL.AUTO_REARM`` set, an error re-arms the receiver once the report is written.

Unit interfaces
---------------

The tables list the signals between units. Streams are valid every cycle once the block is out of reset. Events are one-cycle pulses with their data valid in the same cycle.

Front end outputs
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - To
     - Meaning
   * - ``fe_i``, ``fe_q``
     - 24 each
     - acq
     - Derotated samples, lane ``k`` in bits ``[8k+7:8k]``, signed
   * - ``fe_index``
     - 32
     - acq
     - Sample index of lane 0 of ``fe_i``
   * - ``fe_pin_index``
     - 32
     - seq
     - Sample index of lane 0 of the samples on the ADC pins in this cycle
   * - ``fe_tag_valid``, ``fe_tag_index``, ``fe_tag_ratio``
     - 1, 32, 16
     - pac
     - Gain step event: first sample with the new gain and the ratio of new to old amplitude gain, unsigned with 14 fraction bits
   * - ``fe_slip_valid``, ``fe_slip_late``, ``fe_slip_index``
     - 1, 1, 32
     - pac
     - Drift slip event: the signal has moved one sample later (``fe_slip_late`` high) or earlier, decided at the given sample
   * - ``fe_freq``
     - 24
     - seq
     - Current NCO frequency word
   * - ``fe_gain_step``, ``fe_sat_window``
     - 1 each
     - seq
     - Counter events

Front end inputs
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From
     - Meaning
   * - ``acq_nco_load``, ``acq_nco_freq``, ``acq_nco_index``
     - 1, 24, 32
     - acq
     - From sample ``acq_nco_index`` on, derotate with frequency ``acq_nco_freq`` and phase zero at that sample. The event arrives at least 64 cycles before that sample reaches the front end input register.
   * - ``pac_trk_valid``, ``pac_trk_re``, ``pac_trk_im``, ``pac_trk_index``
     - 1, 32, 32, 32
     - pac
     - Carrier tracking error vector, applied from sample ``pac_trk_index``, which is at least 64 cycles ahead
   * - ``sts_trk_*``, ``pld_trk_*``
     - as above
     - sts, pld
     - The same for the sequence unit and the payload
   * - ``pac_freeze``, ``pac_freeze_index``
     - 1, 32
     - pac
     - AGC freeze: no AGC window that ends at or after this sample makes a step, until the attempt ends

Acquisition outputs
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - To
     - Meaning
   * - ``acq_mf_i``, ``acq_mf_q``
     - 48 each
     - pac
     - Matched filter outputs, lane ``k`` in bits ``[16k+15:16k]``, signed
   * - ``acq_mag``
     - 60
     - pac
     - Search magnitudes, lane ``k`` in bits ``[20k+19:20k]``, unsigned
   * - ``acq_mf_index``
     - 32
     - pac
     - Index of lane 0 of the matched filter outputs
   * - ``acq_detect``, ``acq_peak_index``
     - 1, 32
     - seq
     - Detection event and the matched filter index of the peak
   * - ``acq_cfo_done``, ``acq_cfo_freq``
     - 1, 24
     - seq
     - Carrier estimate ready, and the frequency word loaded
   * - ``acq_coh_start``, ``acq_coh_origin``
     - 1, 32
     - pac
     - Start coherent accumulation with tap 0 of pass 0 at matched filter index ``acq_coh_origin``, which is at least 32 cycles ahead
   * - ``acq_srch_restart``, ``acq_srch_origin``
     - 1, 32
     - pac, seq
     - Start a new search with its first pass at matched filter index ``acq_srch_origin``, which is at least 32 cycles ahead, at every detection candidate
   * - ``acq_testing``
     - 1
     - seq
     - A detection candidate is under test, for the acquisition timeout
   * - ``acq_coh_strong``
     - 1
     - pac
     - The detection was strong, so the accumulator runs its preamble check, valid with ``acq_coh_start``

Accumulator outputs
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - To
     - Meaning
   * - ``pac_srch_valid``
     - 3
     - acq
     - Per lane, an updated search sum is present
   * - ``pac_srch_sum``
     - 84
     - acq
     - Updated leaky sums, lane ``k`` in bits ``[28k+27:28k]``
   * - ``pac_srch_pos``
     - 30
     - acq
     - Search position of each lane, 10 bits per lane
   * - ``pac_srch_index``
     - 32
     - acq
     - Matched filter index of lane 0
   * - ``pac_sfd``, ``pac_sfd_index``, ``pac_sfd_time``
     - 1, 32, 40
     - seq, fpt
     - SFD declared. The index and time base of tap 0 of the pass that holds the last SFD symbol
   * - ``pac_done``
     - 1
     - seq, fpt
     - The CIR is final and may be read
   * - ``pac_error``, ``pac_error_code``
     - 1, 4
     - seq
     - The attempt ends with SFD timeout, false SFD or RAM error
   * - ``pac_peak_tap``, ``pac_symbols``, ``pac_slip_pending``
     - 10, 16, 2
     - seq, fpt
     - Peak tap of the CIR, committed passes, and the signed slip not yet applied to the committed set
   * - ``pac_saturated``, ``pac_slips``
     - 1, 8
     - seq
     - Sticky saturation flag and net applied slips of the attempt
   * - ``pac_corrected``, ``pac_reject``
     - 1 each
     - seq
     - Counter events for a corrected RAM word and a rejected SFD candidate
   * - ``pac_freeze``, ``pac_freeze_index``, ``pac_trk_*``
     - as above
     - fe
     - AGC freeze and tracking error
   * - ``pac_rd_valid``, ``pac_rd_data``, ``pac_rd_error``
     - 1, 448, 1
     - fpt
     - Read data for ``fpt_rd_req``: 8 corrected taps, tap ``t + k`` in bits ``[56k+55:56k]`` (in-phase in the low 28 bits), and an uncorrectable-error flag
   * - ``pac_pld_rd_valid``
     - 1
     - pld
     - Read data on ``pac_rd_data`` for ``pld_rd_req``
   * - ``pac_win_valid``, ``pac_win_data``, ``pac_win_error``
     - 1, 56, 1
     - seq
     - Read data for ``seq_win_req``

Other inputs of the accumulator are ``fpt_rd_req`` and ``fpt_rd_tap`` (10 bits, a multiple of 8), and ``seq_win_req``, ``seq_win_tap`` (10 bits) and ``seq_cir_hold``. A read request is held until its valid pulse. The first-path reads and the window reads both read the committed set, and the accumulator serves at most one read per cycle, the first-path read first.

Sequence unit outputs
~~~~~~~~~~~~~~~~~~~~~

The sequence unit takes the derotated lanes ``fe_i``, ``fe_q`` and ``fe_index``, the slip events of the front end, ``pac_sfd``, ``pac_sfd_index``, ``pac_peak_tap`` and ``pac_slip_pending``, the key and counter copy ``cfg_sts_key`` and ``cfg_sts_counter`` (128 bits each, byte 0 in bits ``[127:120]``) with ``cfg_sts_fresh``, ``cfg_frame_s16``, ``cfg_frame_sts_blocks`` and ``cfg_sts_trk_en``, and the read requests ``fpt_sts_rd_req`` with ``fpt_sts_rd_row`` (4 bits) and ``seq_sts_win_req`` with ``seq_sts_win_tap`` (8 bits).

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - To
     - Meaning
   * - ``sts_trk_valid``, ``sts_trk_re``, ``sts_trk_im``, ``sts_trk_index``
     - 1, 32, 32, 32
     - fe
     - Tracking error vector of one 128-pulse block, as ``pac_trk_*``
   * - ``sts_mid_valid``, ``sts_mid_index``
     - 1, 32
     - fe
     - Index of the sample that carries the middle STS pulse, sent at least 64 cycles ahead
   * - ``sts_key_used``
     - 1
     - seq
     - The key and counter copy was taken at the SFD, so the shadow set is no longer fresh
   * - ``sts_done``, ``sts_saturated``, ``sts_stale``
     - 1 each
     - fpt, seq
     - The STS CIR is final, with its sticky saturation flag and the flag that the attempt had no fresh key and counter
   * - ``sts_origin``
     - 12
     - fpt
     - Samples from ``pac_sfd_index`` to the sample that tap 0 covers for STS pulse 0
   * - ``sts_drift_ref``, ``sts_drift_sum``, ``sts_drift_count``
     - 16, 32, 16
     - fpt
     - Drift fraction of the first front-end drift event on the STS pulse paths, the sum and the number of those events
   * - ``sts_rd_valid``, ``sts_rd_data``
     - 1, 640
     - fpt
     - Row ``fpt_sts_rd_row`` of the STS CIR, column ``c`` (tap ``16*row + c``) in bits ``[40c+39:40c]``, in-phase in the low 20 bits
   * - ``sts_win_valid``, ``sts_win_data``
     - 1, 40
     - seq
     - Tap ``seq_sts_win_tap`` (8 bits) for ``seq_sts_win_req``

A read request is held until its valid pulse, and the first-path read is served first. Reads wait while the window accumulates. ``seq_stop`` and ``seq_start`` withdraw a first-path read, which then gets no valid pulse.

Front end outputs for the timestamps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - To
     - Meaning
   * - ``fe_drift_valid``, ``fe_drift_frac``, ``fe_drift_index``
     - 1, 16, 32
     - pac, sts
     - Fraction of a sample that the drift accumulator holds just before sample ``fe_drift_index``, the start of a coherent pass, signed with 14 fraction bits
   * - ``fe_mid_valid``, ``fe_mid_phase``
     - 1, 16
     - fpt
     - NCO phase at sample ``sts_mid_index``, in units of 2^-16 turn

The accumulator turns the drift fractions of its committed passes into ``pac_drift_ref`` and ``pac_drift_sum`` (16 and 32 bits, to fpt), the fraction at the SFD pass and the sum over every committed pass, from which the first-path unit corrects the preamble timestamp for the drift inside the accumulation. The first-path unit ends an attempt whose preamble CIR fails its quality limit with ``fpt_error`` and ``fpt_error_code`` (to seq), which also carry the STS quality and path mismatch errors.

First path outputs
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - To
     - Meaning
   * - ``fpt_pre_valid``
     - 1
     - pld
     - Preamble results valid, ``fpt_fp`` holds the preamble first path
   * - ``fpt_done``
     - 1
     - seq
     - Results valid
   * - ``fpt_ts``, ``fpt_fp``, ``fpt_pnr``
     - 40, 16, 16
     - seq
     - Preamble timestamp, first path (tap times 64 plus fraction), peak-to-noise ratio
   * - ``fpt_tap_i``, ``fpt_tap_q``, ``fpt_amp``
     - 28, 28, 16
     - seq
     - First-path tap and amplitude
   * - ``fpt_rd_req``, ``fpt_rd_tap``
     - 1, 10
     - pac
     - CIR read request
   * - ``fpt_sts_rd_req``, ``fpt_sts_rd_row``
     - 1, 4
     - sts
     - STS CIR read request, taps ``16*row`` to ``16*row + 15``
   * - ``fpt_error``, ``fpt_error_code``
     - 1, 4
     - seq
     - The attempt ends with the preamble quality, STS quality or path mismatch error
   * - ``fpt_sts_ts``, ``fpt_sts_fp``, ``fpt_sts_pnr``, ``fpt_sts_amp``
     - 40, 16, 16, 16
     - seq
     - STS timestamp, first path, peak-to-noise ratio and amplitude
   * - ``fpt_sts_tap_i``, ``fpt_sts_tap_q``
     - 20, 20
     - seq
     - STS first-path tap

Payload unit
~~~~~~~~~~~~

The payload unit takes the derotated lanes ``fe_i``, ``fe_q`` and ``fe_index`` with the slip events of the front end, ``pac_sfd`` and ``pac_sfd_index``, ``fpt_pre_valid`` with the preamble first path ``fpt_fp``, the frame fields ``cfg_frame_pld_en``, ``cfg_frame_pld_burst``, ``cfg_frame_sts_blocks``, ``cfg_frame_l`` and ``cfg_frame_s16``, the ``PLD_CFG`` fields ``cfg_pld_trk_en`` and ``cfg_pld_soft_shift``, ``seq_start``, ``seq_stop`` and ``seq_pld_rd_addr``. It reads its finger weights from the committed CIR through the accumulator read port.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - To
     - Meaning
   * - ``pld_rd_req``, ``pld_rd_tap``
     - 1, 10
     - pac
     - CIR read request, 8 taps from ``pld_rd_tap`` (a multiple of 8), answered by ``pac_pld_rd_valid`` with the data on ``pac_rd_data``
   * - ``pld_trk_valid``, ``pld_trk_re``, ``pld_trk_im``, ``pld_trk_index``
     - 1, 32, 32, 32
     - fe
     - Decision-directed tracking error of a group of coded bits, as ``sts_trk_*``
   * - ``pld_length_valid``, ``pld_length``
     - 1, 8
     - seq
     - The length octet has been decoded
   * - ``pld_done``
     - 1
     - seq
     - The payload was decoded and its CRC matched
   * - ``pld_error``, ``pld_error_code``
     - 1, 4
     - seq
     - The attempt ends with the length or CRC error
   * - ``pld_rd_data``
     - 32
     - seq
     - Payload buffer word ``seq_pld_rd_addr`` (5 bits), octet ``4w`` in bits [7:0], the cycle after the address
   * - ``pld_status``
     - 32
     - seq
     - The value of ``PLD_STATUS``

The accumulator serves its reads in the order first path, payload, window, at most one per cycle. The first-path unit raises ``fpt_pre_valid`` for one cycle when ``fpt_fp`` holds the preamble first path of the attempt, which is before it starts on the STS CIR.

Sequencer outputs
~~~~~~~~~~~~~~~~~

``seq_start``, ``seq_arm_index`` (32), ``seq_stop``, ``seq_cir_hold``, ``seq_win_req`` and ``seq_win_tap``, and the configuration fields of every register, each a port named ``cfg_`` followed by the register and field name in lower case (for example ``cfg_frame_l``, ``cfg_acq_leak_shift``, ``cfg_code`` with all 254 code bits). A unit derives ``P``, ``S`` and other products from these fields itself, registered at ``seq_start``.
