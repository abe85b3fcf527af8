Reference model
===============

The reference model in ``dv/model`` is a bit-exact C model of one receive attempt. It takes the register image and the ADC samples on the pins from the first sample of the attempt on, and it produces the 16-word report, the committed preamble CIR and the STS CIR that the block gives for the same input. It is written from the unit specifications alone and never from the RTL, so that the testbench can use it as the expected value for every frame.

The model runs sample by sample in sample-index order. Each sample passes the front end (DC removal, digital gain, NCO and rotation CORDIC, AGC windows, drift accumulator), the matched filter, the accumulator (search sums, coherent passes, symbol metric, SFD detector) and, once the CIR is final, the first-path search. The derotated samples also enter the STS window. Events between units (NCO load, tracking updates, AGC freeze, gain tags, slips) are applied at their own sample index, as the specifications define them, so the model needs no pipeline latencies apart from the candidate cycles below. All state lives in a context, so you can run several instances side by side.

Acquisition
-----------

The search detector takes the search sums of the accumulator in index order and applies the threshold, floor, clip and confirmation rules of the acquisition specification. A confirmed crossing gives a candidate when no candidate is under test, or when its position is more than ``TRN_ACQ_SPAN`` (16) positions from that of the candidate under test, modulo ``P``. The far candidate then replaces the one under test, which is dropped without a result. A near crossing is left alone and keeps its confirmation count, so once the test has failed, the next pass end with ``C >= CONFIRM + 1`` gives a candidate. At every candidate the search restarts at ``idx[e] + 1 + ceil(256/P)*P``, where ``e`` is the element that ends the candidate pass, and the accumulator model starts a search pass 0 there.

A candidate is strong when the largest sum of its pass is at least ``TRN_ACQ_STRONG`` (4) times the floor of that pass. While the restarted search goes on, the model captures the carrier outputs ``t[2]`` to ``t[N+1]`` and their quarter sums. A weak candidate passes without a test. A strong one must pass the preamble test of the acquisition specification, with its ratio ``TRN_ACQ_PRE_RATIO`` and its lower limit on ``W``. The test takes the quarter products alone for ``N = 1``, adds them to the symbol products for ``N`` of 2 to 4, and leaves them out from ``N = 5`` on. A candidate that passes is the detection. The carrier word, the NCO load index and the coherent origin are computed at once, but the result of the test, pass or fail, is held for the cycle in which the block gives it, because a far candidate found before that cycle still replaces the one under test.

The model follows the candidates cycle by cycle because the sequencer reads ``acq_testing`` and ``acq_srch_restart`` for its acquisition timeout and races ``acq_detect`` against it. Output ``n`` is on ``acq_mf_i`` and ``acq_mag`` in push ``n / 3`` (rounded down) plus 18, after the front end and the matched filter. A candidate is found 14 cycles after the element that ends its pass is on ``acq_mag``, and ``acq_srch_restart`` follows in the next cycle, which is the first cycle of the test. ``acq_detect`` follows output ``t[N+1]`` after the latency given in Latency and margins of the acquisition specification, which depends on ``N`` and on the lane of ``t[N+1]``. The lane is ``t[N+1]`` modulo 3, because the first sample of an attempt is in lane 0. A candidate that passes is under test up to its ``acq_detect`` cycle, one that fails up to the cycle after it, and one that is replaced up to the cycle in which the new candidate is found. A candidate found in or after the ``acq_detect`` cycle of one that passed is ignored, because the detection has been made.

Push ``c`` is cycle ``c + 7`` of the sequencer counter, so a timeout value ``T`` falls due in push ``256*T - 7``. The model ends the attempt with ``TRN_ERR_ACQ_TIMEOUT`` in the first push from then on in which the state is still ``SEARCH`` and either no candidate is under test or ``acq_srch_restart`` is sent. It applies the timeout before the detection events of the same push, but ``acq_testing`` is high in the ``acq_detect`` cycle, so a timeout that falls due there waits and the detection wins. At ``acq_detect`` the state moves to ``CFO``, and in the next push ``acq_cfo_done`` moves it to ``ACCUM`` and applies the NCO load and the coherent start of the accumulator, with the strength of the candidate as ``acq_coh_strong``.

Every candidate of an attempt is kept in a log. ``trn_acq_candidate(ctx, k, item)`` returns entry ``k``. Only the first 64 candidates are kept, while trace item 16 counts them all.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - ``TRN_CAND_END_INDEX`` (0)
     - Index of the element that ends the candidate pass
   * - ``TRN_CAND_PEAK_INDEX`` (1)
     - Peak index ``n_pk``
   * - ``TRN_CAND_PASS_NUMBER`` (2)
     - Number of the candidate pass, as the threshold rules count it
   * - ``TRN_CAND_X_SUM`` (3), ``TRN_CAND_W_SUM`` (4)
     - Sums ``X`` and ``W`` of the test, zero when no test was made
   * - ``TRN_CAND_PASSED`` (5)
     - 1 when the candidate passed and was not replaced afterwards
   * - ``TRN_CAND_EVENT_INDEX`` (6)
     - Index of the output that decided the candidate, zero for one replaced before that
   * - ``TRN_CAND_ORIGIN`` (7)
     - Origin of the search restart at the candidate
   * - ``TRN_CAND_STRONG`` (8)
     - 1 for a strong candidate
   * - ``TRN_CAND_REPLACED`` (9)
     - 1 when a far candidate replaced it
   * - ``TRN_CAND_FOUND_CYCLE`` (10)
     - Push in which the candidate was found
   * - ``TRN_CAND_LEAVE_CYCLE`` (11)
     - Last push under test, or -1 when the attempt ended before the candidate was decided

``trn_acq_testing_at(ctx, c)`` gives ``acq_testing`` in push ``c`` from this log. It is high after the found push up to the leave push of a candidate.

Preamble check
--------------

The accumulator model applies both rules of the preamble check in the SFD detection section of the accumulator specification, and only after a strong detection. For the negative rule it finds ``A`` from the first value of the configured pattern that is not +1 and reads pass ``j - A`` back from the SFD history. The history holds the last 16 passes, which covers ``A`` up to 15. A level pass or a wait pass is judged by the decision that it entered into the history, and an erased pass is not judged. For the commit rule the model counts the passes that are not erased and are neither level nor wait passes, from coherent start on, and compares ``N`` after the commit decision of the pass that brings the count to ``2 * N_sfd``.

Both rules act after the SFD look-up of the pass, so a pass that declares the SFD is not ended by them. They report the outcome at the end of the pass, with the boundary slip of the next pass counted as for the ``TIMEOUT`` rule.

STS window
----------

The sequence unit is modelled in ``trn_model_sts.c``. At arm the model copies the key, the counter, the fresh flag and ``STS_CFG``, and computes the ``128*B`` polarities with its own AES-128. When the accumulator declares the SFD, the model places the window at ``R`` from the SFD pass start, the peak tap and the pending slip, clears the taps, and replays the derotated samples since ``R - 128`` from a ring of 2,048 samples. The ring is needed because the model decides the SFD at the end of the pass, while the block decides it soon after the peak taps, and for ``P`` near 1,024 the window can start before the pass ends. From then on every sample goes through the rules of the sequence unit specification: the slips with ``X >= s``, the dropped sample of a late slip, the 16 saturating additions, the centre-tap block sums with their tracking event at ``n_b + 384``, and the middle pulse. When both the preamble first path and the end of the window have come, the model runs the first-path engine of ``trn_model_fpt.c`` on the 256 STS taps with ``P = 256``, ``BACK`` limited to 255, a noise window of 64 taps at 128 taps from the peak, and ``2*B`` in place of the symbol count, so that the amplitude comes out per pulse. It rebuilds the STS timestamp from ``pac_sfd_time``, the origin of tap 0 (``sts_origin``), the drift correction of the front-end drift events that fall within the paths of the pulses (``0 <= X - R <= 16*(K - 1)``, counted from the placement of the window) and the antenna delay, and applies the cross-check in the order of the first-path specification: a stale key and counter, ``PNR_MIN_S``, ``AMP_MIN``, then ``PATH_LIMIT``. The outcome of the attempt is ``TRN_OK``, ``TRN_ERR_STS_QUALITY`` or ``TRN_ERR_PATH_MISMATCH``, and report words 4 to 15 are filled for all three. 2,048 positions before the middle pulse the window asks the front end for the NCO phase of the sample 2,048 later, the front end moves that sample by its own slips from the request on, and word 14 carries the phase of the sample it reaches.

The window keeps its taps across attempts and is cleared only by the next SFD, as in the block. ``trn_sts_query(ctx, TRN_STS_WINDOW)`` says what the taps hold after an attempt:

.. list-table::
   :header-rows: 1

   * - Value
     - Taps
   * - ``TRN_STS_WINDOW_KEPT`` (0)
     - The attempt ended before its SFD, and the taps are those of an earlier window
   * - ``TRN_STS_WINDOW_PARTIAL`` (1)
     - The attempt ended inside its window. The taps depend on where ``seq_stop`` fell, which the model does not know, so they must not be compared
   * - ``TRN_STS_WINDOW_FINAL`` (2)
     - The window reached its end, and every tap is exact

Payload
-------

The payload unit is modelled in ``trn_model_pld.c``. At arm the model copies ``PLD_EN``, the burst code and ``PLD_CFG``. When the first-path engine has run on the preamble CIR without error, it forms the eight finger weights, the soft-bit shift ``sh`` and the payload origin from ``fpt_fp``, and it takes ``s`` from the first SFD of the attempt. From then on every derotated sample goes through the rules of the payload specification: the drift slips with ``X >= s`` (a late slip drops its sample), the position ``u(n)``, the exact complex combiner sum of each coded bit, its end sample and soft value, and the decision-directed groups of at least eight pulses with their tracking event at ``n_g + 384``. Groups in coded bits 60 to 159 send no event, and later groups send one only below ``2*T``.

Each pair of soft values is one trellis step. At step 63 the model decodes block 0 and takes the length octet. A length above 127 ends the attempt with ``TRN_ERR_LENGTH`` at that sample. Otherwise the model keeps making steps until step ``max(E, 63)``, where ``E = 8*(N + 3) + 5``, decodes the whole payload, and compares the CRC, which ends the attempt with ``TRN_OK`` or ``TRN_ERR_CRC``. The model decides there, a little earlier than the block, whose final traceback and report follow some cycles later.

The reference decoder ``trn_model_viterbi`` follows the Viterbi decoder section of the payload specification step by step: the branch costs, the 10-bit modulo path metrics with their start values, the tie rule, the lowest-numbered best state, the regular blocks of 16 steps traced back from step ``16*j + 63``, and the final traceback from state zero at ``E``. It keeps every decision, so it never needs the 128-word limit of the register file.

``dv/gen/trn_pld_check.py`` checks the CRC, the code, the reference decoder and whole generated payload frames through the model against forms written independently of it (see the verification document, Payload code and model).

The packet of an attempt is the 16 report words followed, for ``TRN_OK`` only, by the data octets packed four to a word with the first octet in bits [7:0]. Word 0 [23:16] holds the number of data octets, and word 15 [23:16] holds the length octet for ``TRN_OK``, ``TRN_ERR_LENGTH`` and ``TRN_ERR_CRC``. The two payload errors fill words 4 to 15 as ``TRN_OK`` does, with the timestamp valid flags of word 1 clear. With ``PLD_EN`` set the attempt moves to ``PAYLOAD`` at the end of the STS window, so the STS quality and path mismatch errors of such an attempt end in ``PAYLOAD``, and ``TRN_OK`` needs the STS check and the payload both passed.

Building
--------

``dv/model/build.sh`` compiles the model with ``gcc -std=c99 -O2`` into ``build/model/libtrn_model.so`` and links the self-test ``build/model/trn_model_selftest``. The sources also compile as C++, which is what Verilator does with them.

For a Verilator testbench, add these files to the command line together with ``+incdir+dv/model`` and ``-CFLAGS -I<repo>/dv/model``:

.. code-block:: text

    dv/model/trn_model.c      dv/model/trn_model_fe.c   dv/model/trn_model_acq.c
    dv/model/trn_model_pac.c  dv/model/trn_model_fpt.c  dv/model/trn_model_seq.c
    dv/model/trn_model_sts.c  dv/model/trn_model_pld.c  dv/model/trn_model_unit.c
    dv/model/trn_model_dpi.c

Do not add ``trn_model_selftest.c``, because it has its own ``main``. In the testbench, ``include "trn_model_dpi.svh"`` inside the module or package that calls the model.

Calling the model over DPI
--------------------------

The DPI functions work on one default context, created on first use. A new context holds the register reset values of the interface specification.

.. list-table::
   :header-rows: 1

   * - Function
     - Use
   * - ``trn_model_set_reg(addr, value)``
     - Write a register of the image, byte address as on APB. Call it for every APB write. ``CTRL.ABORT`` ends a running attempt, ``CTRL.RELEASE`` releases a held CIR, and ``CTRL.ARM`` is ignored
   * - ``trn_model_arm(time0)``
     - Start an attempt. The register image is latched here, so call it in the arm cycle or later but before the first push. ``time0`` is ``tb_time`` of the first-sample cycle
   * - ``trn_model_push(i0, q0, i1, q1, i2, q2, tb_sync, tb_time)``
     - Push one cycle of pin samples, starting with the first-sample cycle (``TRN_ARM_LAT`` cycles after the arm write). Returns 1 once the outcome is decided, after which further pushes are ignored until the next arm
   * - ``trn_model_ram_flip(tap, n)``
     - Plant an uncorrectable word at committed tap ``tap`` of the CIR RAM for the attempt armed last. Call it after ``trn_model_arm``. The first coherent or test pass that reads that tap for a matched filter output ``n`` or later (``n`` counted from the first pushed sample) ends the attempt with ``TRN_ERR_RAM``, as the accumulator specification states for a pass that reads an uncorrectable word. The search passes, the rescale pass and the read ports are not covered
   * - ``trn_model_report_word(k)``
     - Report word ``k`` (0 to 15) of the last attempt
   * - ``trn_model_cir_i(tap)``, ``trn_model_cir_q(tap)``
     - Committed CIR tap as the preamble window returns it
   * - ``trn_model_rf_gain()``
     - Code on ``rf_gain`` in the cycle of the last push
   * - ``trn_model_done()``
     - 1 when the report of the armed attempt is ready
   * - ``trn_model_sts_cir_i(tap)``, ``trn_model_sts_cir_q(tap)``
     - STS CIR tap (0 to 255) as the STS window returns it
   * - ``trn_model_sts_query(item)``
     - STS window result, items as for ``trn_sts_query`` below
   * - ``trn_model_trace(item)``
     - Internal result ``item`` of the last attempt, as ``trn_trace`` below
   * - ``trn_model_acq_candidate(number, item)``
     - Entry ``number`` of the candidate log of the last attempt, as ``trn_acq_candidate`` above
   * - ``trn_model_acq_testing(cycle)``
     - ``acq_testing`` in push ``cycle`` of the last attempt, as ``trn_acq_testing_at`` above
   * - ``trn_model_packet_words()``, ``trn_model_packet_word(k)``, ``trn_model_packet_keep(k)``
     - Length of the packet of the last attempt in words, word ``k`` of it (report words first, then the payload words) and the ``m_axis_tkeep`` of word ``k``
   * - ``trn_model_pld_query(item)``
     - Payload result, items as for ``trn_pld_query`` below
   * - ``trn_model_vit_clear()``, ``trn_model_vit_pair(a, b)``, ``trn_model_vit_decode(end_step)``, ``trn_model_vit_bit(t)``
     - The reference decoder on pairs handed over one at a time. ``trn_model_vit_decode`` returns the number of decoded bits, ``E - 5``, or -1 when fewer than ``max(E, 63) + 1`` pairs were given

The attempt number in report word 0 counts the arms of the context from 0. Compare it only when the testbench arms the block and the model in step, or mask it.

Calling the model from Python
-----------------------------

The shared library gives the same calls on an explicit context: ``trn_new``, ``trn_free``, ``trn_set_reg``, ``trn_arm``, ``trn_push`` (samples and sync as ``int``, time as ``uint64``), ``trn_done``, ``trn_report_word``, ``trn_cir_i``, ``trn_cir_q`` and ``trn_rf_gain``. With ``ctypes``, declare the context as ``c_void_p``:

.. code-block:: python

    lib = ctypes.CDLL("build/model/libtrn_model.so")
    lib.trn_new.restype = ctypes.c_void_p
    lib.trn_set_reg.argtypes = [ctypes.c_void_p, ctypes.c_uint32, ctypes.c_uint32]
    lib.trn_arm.argtypes = [ctypes.c_void_p, ctypes.c_uint64]
    lib.trn_push.argtypes = [ctypes.c_void_p] + [ctypes.c_int] * 7 + [ctypes.c_uint64]
    lib.trn_report_word.argtypes = [ctypes.c_void_p, ctypes.c_int]
    lib.trn_report_word.restype = ctypes.c_uint32

``trn_sts_cir_i``, ``trn_sts_cir_q`` and ``trn_sts_query(ctx, item)`` give the STS window. The items of ``trn_sts_query`` are listed in ``trn_model.h``: placed, ``R``, done and its sample, saturated, the middle-pulse request and the sample it names, the tracking events sent, stale, the fresh flag, the samples accumulated, the window state, and the late and early slips counted. ``trn_sts_track_event(ctx, k, item)`` returns the index (item 0), real part (1) and imaginary part (2) of tracking event ``k``.

``trn_pld_query(ctx, item)`` returns the payload results listed in ``trn_model.h``: enabled, the length octet and its flag, the octets decoded, the received and computed CRC, done and error, the fingers and their first tap, the soft-bit shift, the coded bits and steps made, the tracking events sent, the sample of the last step, the value of ``PLD_STATUS`` and the slips counted. ``trn_pld_soft(ctx, i)`` returns the soft value of coded bit ``i``, and ``trn_packet_words``, ``trn_packet_word`` and ``trn_packet_keep`` give the packet.

``trn_trace(ctx, item)`` returns internal results of the last attempt (detection and peak index, carrier word, NCO load index, coherent origin, SFD index, passes, commits and others, listed in ``trn_model.h``). Item 16 is the number of candidates of the attempt and item 17 the origin of the last search restart (0 when there was none). The detection items (2, 3 and 12) are set at ``acq_detect`` and the carrier items (4, 5 and 6) at ``acq_cfo_done``, so they stay zero when the timeout wins. Setting the environment variable ``TRN_MODEL_DEBUG`` makes the model print on standard error one line per search pass (pass and its number, a blocked decision, largest sum, its position and index, and the threshold), one when a candidate is found, with its strength, one when it passes, fails or is replaced (peak, strength, ``x``, ``W``, the found and leave pushes and the restart origin), one with the carrier word, the load and origin indices and the strength at ``acq_cfo_done``, and one per coherent pass.

Unit functions
--------------

The matched filter and the CIR RAM pipeline testbenches can use these functions directly.

.. list-table::
   :header-rows: 1

   * - Function
     - Result
   * - ``trn_model_mf(code, L, s16, x_i, x_q, count, y_i, y_q)``
     - Matched filter outputs of a sample array, output ``n`` with newest sample ``n``
   * - ``trn_model_mf_quarters(...)``
     - The four quarter sums of every output, four entries per output
   * - ``trn_model_search_update(sum, mag, k, first, &sat)``
     - One leaky search sum update
   * - ``trn_model_coherent_update(ci, cq, scale, yi, yq, first, &ni, &nq, &sat)``
     - One coherent tap update with pending scale
   * - ``trn_model_secded_encode(data)``, ``trn_model_secded_decode(word, &data)``
     - The CIR RAM code. Decode returns 0 for a clean word, 1 for a corrected one, 2 for an uncorrectable one
   * - ``trn_model_derotate``, ``trn_model_vector_angle``, ``trn_model_acq_angle``
     - Rotation CORDIC and the two vectoring CORDICs
   * - ``trn_model_mid_sample(request, slip_index, slip_late, count)``
     - Sample whose NCO phase the front end captures for a middle-pulse request, moved by the slips from ``request - 2048`` on
   * - ``trn_model_acq_pulse(before, centre, after)``, ``trn_model_acq_lag_freq(w_i, w_q, N, recip)``
     - Pulse-filtered output ``w`` of a carrier capture, and the residual frequency word ``f`` from ``w[2]`` to ``w[N+1]`` for ``N`` of 2 or more
   * - ``trn_model_acq_preamble(w_i, w_q, zq_i, zq_q, wq, N, &x, &w)``
     - Preamble test of a strong candidate on ``w[2]`` to ``w[N+1]``, the quarter sum ``Zq`` and its energy ``Wq``, which count only for ``N`` up to 4. It returns 1 when the candidate passes and gives the sums ``X`` and ``W`` that it compares
   * - ``trn_model_acq_detect_latency(N, lane)``
     - Cycles from output ``t[N+1]`` on ``acq_mf_i`` to ``acq_detect``, for ``t[N+1]`` in the lane given
   * - ``trn_model_thr_factor(k, n)``
     - Threshold factor ``H(k, n)`` of the search detector, with ``k`` of 0 read as 1 and passes from 63 on read as 63
   * - ``trn_model_aes128(key, in, out)``, ``trn_model_aes128_expand(key, round_keys)``, ``trn_model_aes_sbox(x)``
     - AES-128 encryption of one block, the 176 bytes of round keys, and one S-box entry. Bytes are in FIPS-197 order
   * - ``trn_model_sts_counter(counter, b, out)``, ``trn_model_sts_polarities(key, counter, B, polarity)``
     - Counter block ``(V + b) mod 2^128``, and the +1 or -1 polarity of all ``128*B`` pulses
   * - ``trn_model_crc16(octets, count)``
     - CRC-16-CCITT of the payload, initial value 0xFFFF
   * - ``trn_model_viterbi(soft_a, soft_b, steps, end_step, bits)``
     - The reference decoder on arrays of soft pairs. It writes ``u[0]`` to ``u[E - 6]`` and returns their number, or -1 when fewer than ``max(E, 63) + 1`` steps are given
   * - ``trn_model_aes_word(key0, .., key3, in0, .., in3, k)``
     - DPI form of one block: key and input as the four ``STS_KEY`` words (byte ``4n`` in bits [31:24] of word ``n``), and ciphertext word ``k`` in the same order

The ``trn_unit_sts_*`` calls run the sequence unit alone: ``trn_unit_sts_arm`` latches the register image, and ``trn_unit_sts_sample``, ``trn_unit_sts_slip`` and ``trn_unit_sts_sfd`` deliver the derotated samples, the slips and the SFD event (``s``, ``q``, ``d``). Tracking events are kept in the context and not sent to a front end.

The ``trn_unit_pac_*`` calls run the accumulator alone on a context. ``trn_unit_pac_arm`` latches the register image and starts search, ``trn_unit_pac_output`` feeds one matched filter output with its index relative to ``seq_arm_index`` and its time base, and ``trn_unit_pac_coh_start`` (origin and strong flag), ``trn_unit_pac_tag``, ``trn_unit_pac_slip`` and ``trn_unit_pac_srch_restart`` (a search pass 0 at the given output) deliver the events of the other units. ``trn_unit_pac_query`` returns the last search sum, the SFD index and time, the done and error results, peak tap, symbols, slips, the last tracking vector and the freeze index, and ``trn_unit_pac_tap`` returns a committed tap.

The ``trn_unit_acq_*`` calls run the search detector alone on returned sums. After ``trn_arm``, ``trn_unit_acq_sum(ctx, index, position, sum)`` takes one returned sum with its matched filter index and position and returns 1 while a candidate is in its carrier estimate and once the attempt has detected. ``trn_unit_acq_output(ctx, index, y_i, y_q, quarter_i, quarter_q)`` delivers one matched filter output with its four quarter sums (either may be ``NULL`` for zeros), from which the model takes the carrier captures of the candidate. The output that completes ``w[N+1]``, or ``t[2]`` itself when ``N = 1``, decides the candidate, and the result is given at once, because a unit testbench has no cycles to race against. A detection sends its events there. ``trn_unit_acq_tag(ctx, index, ratio)`` delivers a gain tag of the front end. ``trn_unit_acq_query`` returns the completed passes, the floor ``M`` and the threshold ``T`` of the last completed pass, the confirmation count, the detection flag, the peak index and the number of the current pass as the threshold rules count it.

Self-test
---------

``build/model/trn_model_selftest`` builds frames in C (m-sequence codes, raised-cosine pulses, multipath, noise, carrier offset with sample drift), runs them through a context with an RF gain stage that follows ``rf_gain``, with zero samples after the frame until the STS window has ended, and prints one ``PASS`` or ``FAIL`` line per test, each name starting with ``model_``, and a closing count. Give test numbers as arguments to run only those. The line for ``dv/suites.txt`` is ``sh dv/model/build.sh && ${BUILD:-build}/model/trn_model_selftest``.

.. list-table::
   :header-rows: 1

   * - Tests
     - Check
   * - ``clean_*``
     - Noise-free frames for L = 31, 63 and 127, S = 4 and 16, and a carrier offset are detected, accumulated and timed within 16 time base units of the true ranging marker
   * - ``acq_peak_*``
     - The detected peak index of a noise-free frame with an integer delay falls exactly on the matched filter output of the pulse centre, modulo ``P``
   * - ``delay_step_*``
     - A one-sample delay of a noise-free frame moves the timestamp by exactly 64
   * - ``noise_only_timeout``, ``sfd_timeout``, ``false_sfd``, ``abort_in_search``
     - The error outcomes, with their report state
   * - ``sts_key_spent_at_sfd``
     - An attempt that reaches coherent start and ends in the SFD timeout leaves the key and counter fresh, so the next arm is not stale, while an attempt that declares a false SFD spends them
   * - ``noise_floor_timeout``
     - Faint noise (0.5 ADC steps rms), whose magnitudes are almost all zero, ends in the acquisition timeout because the pass mean is floored at 4
   * - ``drift_*``, ``multipath_*``, ``agc_*``
     - Plus and minus 40 ppm with sample drift, also with noise (slips reported, timestamp within a sample), noisy multipath, and AGC steps. ``agc_steps_sfd_high_snr`` is the SFD pattern 0, +1, 0, -1, +1, 0, 0, -1 at high SNR, where the AGC must freeze at the first erased pass
   * - ``two_contexts``, ``thr_table``, ``secded_code``
     - Independent contexts, and entries of the threshold table and the SEC-DED masks against the published values
   * - ``acq_threshold_passes``, ``acq_floor_clip``, ``acq_floor_minimum``
     - The search detector on returned sums of ``P = 128``, with thresholds, floors and peak indices worked by hand from the detection rules: a sum equal to the threshold does not cross and one above it does, a large sum is clipped out of the floor, the floor minimum of 64, and a leak shift of 0 read as 1
   * - ``acq_confirm_wrap``, ``acq_confirm_restart``, ``acq_first_largest``
     - Confirmation across the pass boundary (positions ``P-1`` and 0 are near), a crossing that is not near restarts the count, and the first of two equal largest sums is the crossing element
   * - ``acq_gain_restart``, ``acq_gain_ignored``, ``acq_gain_extend``
     - Gain tags in search: an up step blocks the decision of the passes that mix gain levels and numbers the next pass 1 again, a down step and an up step that reaches no output of the attempt change nothing, and a second up step before the restart extends the blocked range
   * - ``acq_gain_extend_late``, ``acq_gain_own_range``
     - A second up step that arrives after the first pass at or after ``R`` of the first step has opened, with ``SETTLE`` = 16. At ``g = idx[e] + 3*SETTLE + 81`` = 640 it still extends the range and that pass keeps its number, and at 641 it starts a range of its own
   * - ``pac_unit_exact_sums``, ``pac_unit_peak_hold``
     - The accumulator alone: exact sums through a gain step with the peak tap moving from ``P/4`` to the impulse once four symbols are committed, and an impulse outside the metric taps of ``P/4``, which leaves one committed symbol and freezes the AGC at pass 1. Passes 1 to 5 score ``r = 0`` there, and the attempt runs on
      * - ``pac_preamble_negative``
     - The accumulator alone on an impulse at ``P/4`` of sign +1, 0 or -1 per pass. With the pattern 0, +1, 0, -1, +1, 0, 0, -1 (``A`` = 7) a -1 at pass 3 ends a strong detection with ``TRN_ERR_SFD_TIMEOUT`` at pass 10 with ten symbols, and a weak detection runs on. An SFD declared at pass 10, whose first value 0 meets the -1 of pass 3, ends nothing, and a gain tag that erases the -1 of pass 3 keeps the attempt running. A -1 at pass 5 ends the attempt at that pass with a pattern of all +1 (``A`` = 0) and at pass 12 with the pattern 0, +1, 0, +1, +1, 0, 0, +1 (``A`` = 7). A 16-symbol SFD that starts with 0 (``A`` = 15) ends it at pass 17 for a -1 at pass 2
* - ``pac_preamble_commits``
     - The same impulse with the pattern 0, +1, 0, -1, +1, 0, 0, -1, which never declares on passes of +1 and 0. With passes 1 and 2 erased by a gain tag, the 16th counted pass is pass 17. Seven symbols there end a strong detection with ``TRN_ERR_SFD_TIMEOUT`` at pass 17, and eight, the last committed by pass 17 itself, let it run on. A weak detection with seven runs on. With a 16-symbol SFD twelve symbols end the attempt at pass 31 and not at pass 15, and an SFD declared on three symbols at pass 15, the 16th counted pass, gives ``pac_done``
   * - ``acq_preamble_passes``, ``acq_sts_fails_restart_pos*``
     - A candidate of ``P = 128`` on eight symbols, whose pass ends at element 511, restarts the search at 768. A turning preamble passes with the exact ``W`` and ``x`` within the CORDIC rounding, and is the detection with its NCO load index. STS signs fail a strong candidate at positions 90 and 4, passes before the origin take no decision however large, and the candidate is under test from the push after it is found up to the push after its ``acq_detect`` push
   * - ``acq_preamble_ratio``, ``acq_preamble_floor``
     - The test rule alone: two symbols of 1,000 and ``b`` fail at ``b`` = 369 and pass at 370, three and nine equal symbols pass with ``W`` of 6,000,000 and 42,000,000, a ``W`` sum of 0 or 1,023 fails whatever the ratio, 1,024 passes, and ``N = 1`` fails on zero quarter sums and on ``Zq`` = 16 against ``Wq`` = 1,024
   * - ``acq_restart_fresh_search``, ``acq_restart_gain_step``, ``acq_two_restarts``
     - After the restart at a candidate the search starts afresh from the origin (pass numbers, thresholds and confirmation), an up step during the test that reaches past the origin blocks and renumbers the passes as in a first search, and a third candidate is detected after two that fail, with the restart origins 768, 3072 and 5376 of the three candidates
   * - ``acq_single_symbol_quarters``
     - With ``N`` of 1 and of 0 (read as 1) a strong candidate is tested on the quarter sums at ``t[2]`` alone. Quarters that turn by half a turn each pass with ``Wq`` = 4,080,000, quarters of 1,000, 1,000, -1,000 and 1,000 fail at a ratio of 0.333, and ``N = 2`` fails on two symbols of unequal magnitude
   * - ``acq_quarter_products``
     - Real sums worked by hand: the quarter products join the symbol products for ``N`` of 2 to 4 and make equal symbols fail, they stay out for ``N = 5``, and with ``N = 1`` they decide alone. Through the candidate path with ``N = 3``, equal symbols pass alone and fail with the quarter rows, with ``W`` raised by exactly ``Wq``
   * - ``acq_candidate_replaced_pos*``, ``acq_candidate_near_pos*``
     - While the candidate at position 90 is under test, a crossing confirmed 17 positions away (107 and 73) replaces it and is the detection with its own restart origin, with ``acq_testing`` high from one candidate to the next and low after ``acq_detect``. One 16 positions away (106 and 74) is left alone with no restart while its count goes on, and once the test has failed it gives the next candidate at the following pass end
   * - ``acq_weak_candidate_untested``
     - With a floor of 307, a largest sum of 1,227 gives a weak candidate that passes on STS symbols untested with ``x`` and ``W`` zero, and 1,228 a strong one that fails
   * - ``pac_search_restart``
     - The accumulator alone: a restart origin writes the magnitude of its output as pass 0, and later passes leak from there
   * - ``sts_then_frame_*``
     - An attempt armed in an STS of random-sign pulses, with a frame 1,500 samples after it: with ``N = 8`` the STS candidates fail and the frame is received within 64 time base units, and with ``N = 1`` (L = 63) the first STS candidate is strong and fails the quarter test. Then either the frame is received as with ``N = 8``, or a later strong STS candidate passes and the preamble check ends the attempt with ``TRN_ERR_SFD_TIMEOUT`` with one symbol committed
   * - ``acq_detect_timeout_race_*``
     - Clean frames moved by whole cycles until ``acq_detect`` falls in the cycle in which the timeout falls due, for ``N`` = 8, 2 and 1. The timeout waits because ``acq_testing`` is high, and the detection wins there as it does one cycle earlier. ``acq_testing`` rises in the cycle after the candidate and falls after ``acq_detect``
   * - ``acq_timeout_after_failed_test``, ``acq_timeout_at_replacement``
     - A timeout that falls due while a strong candidate on symbols of random sign is under test ends the attempt in the push after the candidate leaves test, and when a stronger preamble half a pass away replaces the candidate, it ends the attempt in the push of ``acq_srch_restart`` of the new candidate
   * - ``pac_unit_level_drop``
     - The accumulator alone, with a 6 dB gain tag while the input falls by 16 dB: two erased passes, a level pass whose ratio ``lambda`` is worked out by hand from its metric, a wait pass, and then the committed tap equal to the hand-computed sum
   * - ``pac_unit_level_no_tag``
     - The same 10 dB drop with no gain tag: three passes in band, the pass that sets the level flag, the level pass and the wait pass, then the hand-computed sum
   * - ``pac_unit_level_faint``
     - A 10 dB drop with no gain tag at the second-last preamble symbol, before the SFD pattern 0, 0, +1, -1, +1, -1, -1, +1: the empty SFD symbols are faint and keep the count in band, the fifth SFD symbol is the level pass, and the SFD is declared at its last symbol with the hand-computed committed tap
   * - ``pac_unit_false_sfd_sum``
     - The false-SFD test on the two passes after the SFD, with the metrics worked by hand: one strong test pass alone does not end the attempt, a sum equal to ``2*FALSE`` passes and one above it is false, with the first test pass erased by a tag the second is tested alone against ``FALSE``, and an early slip in the SFD pass holds for both test passes and is dropped before the final CIR
   * - ``pac_unit_peak_window``
     - A path 56 taps after ``P/4`` that is stronger than the path at ``P/4 + 1``: once four symbols are committed the peak tap moves to ``P/4 + 1``, because the peak is searched only within 16 taps of ``P/4``
   * - ``cfo_lags_*``
     - Noise-free frames with a carrier of 0.1 to 0.45 turn per symbol and ``CFO_SYMBOLS`` of 2, 4, 8 and 15, so that every longest lag ``D*`` is used and lags 2 to 8 must be unwrapped: the loaded word is within 8 of the true one
   * - ``mid_sample``, ``sts_mid_request``
     - The capture sample of a middle-pulse request against late and early slips before, at and after it and before its base, and the request of the sequence unit alone with no slip, an early slip and a late slip at the first sample past ``8*K - 2048``
   * - ``cfo_products``
     - The pulse filter of the capture outputs with its floor, and the frequency word of ``N`` = 2 and of ``N`` = 3 at 0.4 turn per symbol, where lag 2 must be unwrapped, against values worked by hand from the carrier estimate rules
   * - ``track_limit``
     - With ``TRK_LIMIT`` zero the final frequency word equals the loaded word, and with the reset limit it does not
   * - ``agc_window_rule``
     - A frame with the AGC on gives the same report with ``WIN_LOG2`` 8 as with 10, because the window is lengthened to 1,024 samples for ``P`` = 1,016
   * - ``pre_quality``
     - With ``FP_QUALITY`` at 0xFFFF a good frame ends in ``TRN_ERR_PRE_QUALITY`` in ``STS``, with its peak-to-noise ratio in word 6, the timestamp and taps zero and the valid flag clear, and with ``FP_QUALITY`` zero the same frame succeeds with the same ratio
   * - ``drift_fraction_*``
     - Noise-free frames with 64-symbol preambles at +15, -15, +40 and -40 ppm: the timestamp with its drift correction is within 8 time base units (3.8 cm) of the true marker
   * - ``speed_200_frames``
     - 200 frames of 60,000 samples in under 20 s
   * - ``aes_fips197``, ``sts_counter_mode``
     - AES-128 and counter mode against the published known answers (see the verification document)

The self-test runs on the register reset values, apart from the frame description (``FRAME``, ``SFD_PATTERN``, ``CODE*``, ``RECIP_P``), ``FE_DC.DC_EN``, ``AGC_CFG.AGC_EN`` and ``SFD_CFG.TIMEOUT``. It sets the timeout to the preamble symbols plus the SFD length of each frame, because the reset value of 44 passes is too short for its 64-symbol preambles. Tests of an error outcome also set ``ACQ_TIMEOUT`` or ``SFD_CFG``.

Limits
------

- The fresh flag of the key and counter is kept in the context. ``trn_set_reg`` of ``STS_COMMIT`` sets it, and the first SFD of an attempt clears it unless a commit came after the arm, so an attempt that ends before its SFD leaves it as it was. The testbench replays the commits in order before each scored arm, so an aborted or unscored attempt that declared its SFD is not seen, and the flag that follows it can differ from the block.
- CIR RAM errors are not modelled. The model never reports ``TRN_ERR_RAM`` or corrected words, so a test that plants errors must expect those fields itself.
- Apart from ``acq_detect``, ``acq_cfo_done`` and the cycles in which a candidate is under test, results that the specification ties to cycles rather than to sample indices are modelled from the pin cycles without the pipeline latency: the state in which an abort ends the attempt once it has reached ``ACCUM``, and gain steps counted up to an outcome other than the acquisition timeout. Keep tests several tens of cycles away from these boundaries.
- The window CIR is the committed set at the end of the last attempt that committed a pass.
- The model never drops a tracking event for being too close to the one before (the front end converts one event in 19 cycles), and it applies the ``c`` and ``k`` of every event at once, so ``fe_freq`` and ``NCO_STATUS`` are not modelled cycle by cycle. The accumulator and the sequence unit send events hundreds of cycles apart, so no test meets this.
- The final frequency word (``trn_fe_final_freq``) includes every tracking update of the attempt, while the block drops an update from ``fe_freq`` when ``seq_stop`` comes less than 21 cycles after its event.
- The payload outcome is decided at the sample of the last step the decoder needs, while the block raises ``pld_done`` or ``pld_error`` after its final traceback. Gain steps and a time base sync in those last cycles would count in the block and not in the model, which the AGC freeze and the tests avoid.
- The model never drops a gain tag. The accumulator holds four waiting tags and drops the oldest for a fifth, which only AGC settings outside the specification can cause.
