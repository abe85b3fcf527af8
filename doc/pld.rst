Payload
=======

The payload unit ``trn_pld`` turns the pulse bursts that follow the STS into soft bits, decodes them with a K = 7 Viterbi decoder, checks the length octet and the CRC, and keeps the decoded octets for the report packet. The frame format specification defines the payload as sent.

The unit combines every payload pulse over eight fingers, taps of the preamble CIR around its first path, which it reads through the accumulator read port while the STS runs. It finds the payload pulses by the same sample positions and drift slips as the sequence unit, so a payload stays aligned at any carrier offset in range. Each coded bit gives one 4-bit soft value, and each pair of soft values is one trellis step of the decoder. The decoded bits are grouped into octets, the first of which is the length octet. The CRC is computed as the octets arrive, and the data octets are written to the payload buffer, which the report writer of the sequencer reads.

Every rule below is written per sample, with the sample index ``n`` of the design specification. Index differences are signed 32-bit values, ``>>`` is an arithmetic shift right (floor division by a power of two), and ``clamp(v, a, b)`` limits ``v`` to ``[a, b]``.

Configuration
-------------

The unit registers its configuration at ``seq_start``. With ``PLD_EN`` clear it stays idle for the whole attempt: it makes no read, sends no event and raises none of its outputs.

.. list-table::
   :header-rows: 1

   * - Value
     - Rule
   * - ``S``
     - 16 when ``cfg_frame_s16`` is set, else 4
   * - ``P``
     - ``2*L*S`` with ``L = cfg_frame_l``
   * - ``K``
     - ``128*B``, with ``B`` the STS block count of the sequence unit (``cfg_frame_sts_blocks`` limited to 8 to 32)
   * - ``b``
     - ``cfg_frame_pld_burst`` lowered to 4 if larger
   * - ``Nb``
     - ``2^b`` pulses per coded bit
   * - ``SHIFT``, ``TRK``
     - ``PLD_CFG.SOFT_SHIFT`` and ``PLD_CFG.TRK_EN``

Soft bits
---------

Fingers
~~~~~~~

The fingers are eight consecutive taps of the final preamble CIR, starting two taps before the first path. When ``fpt_pre_valid`` is raised, the unit takes ``fpt_fp`` and forms the nearest whole tap and its unwrapped value:

.. code-block:: text

    Fr = ((fpt_fp + 32) >> 6) mod P
    Fu = Fr - P    when Fr >= 3*P/4
    Fu = Fr        otherwise

Finger ``f`` (0 to 7) is tap ``(Fr - 2 + f) mod P``. The channel sits near tap ``P/4`` of the CIR, so ``Fu`` places the fingers on the side of the peak where the first path really is. The unit reads the 16 taps from ``G = 8*floor(((Fr - 2) mod P) / 8)`` on with two first-path style reads of eight taps, at ``G`` and ``(G + 8) mod P``. These reads reach the RAM after the first-path reads of the attempt and before any window read (see Accumulator read port).

With ``I_f`` and ``Q_f`` the 28-bit parts of finger ``f``, the weights are

.. code-block:: text

    m    = OR over f of (|I_f| OR |Q_f|)       (bitwise)
    w    = number of bits of m (0 when m = 0)
    sw   = max(w - 7, 0)
    W_f  = (I_f >> sw) + j*(Q_f >> sw)

so both parts of every weight lie in -128 to 127 and the largest one uses the full range. The weight energy and the soft-bit shift are

.. code-block:: text

    E  = sum over f of (Re(W_f)^2 + Im(W_f)^2)
    e  = number of bits of E (0 when E = 0)
    sh = SHIFT + ((b + e) >> 1)

The noise of the combiner output grows with the square root of ``Nb * E``, so ``sh`` keeps the soft bits at about the same noise level for every burst length and channel. ``SHIFT`` sets that level. The reset value 3 gives a noise of about two soft-bit steps when the AGC holds the reset targets of ``AGC_TARGET``.

Pulse positions
~~~~~~~~~~~~~~~

The unit takes ``s = pac_sfd_index`` at the first ``pac_sfd`` of the attempt and counts the drift slips exactly as the sequence unit does (see the sequence unit specification, Drift slips): every ``fe_slip_valid`` event of the attempt with ``X - s >= 0`` counts, also one that came before ``pac_sfd``, a late slip at ``X`` drops sample ``X``, and an early slip at ``X`` skips one position. With ``late(n)`` and ``early(n)`` the numbers of late and early slips with ``s <= X <= n``, sample ``n`` has the payload position

.. code-block:: text

    u(n) = n - s - late(n) + early(n) - (2*S + 2048 + 16*K + Fu - 2)

Tap ``t`` of the final CIR holds the path that arrived at sample ``s + t`` for the last SFD symbol. The STS starts ``2*S + 1024`` samples after it, and the payload ``16*K + 1024`` samples after the STS, so finger ``f`` of payload pulse ``j`` is the sample with ``u(n) = 16*j + f``. In the terms of the sequence unit, ``u(n) = v(n) - (16*K + 1024 + Fu - 2 - q - d)``, where ``v(n)`` is the window position and ``q + d`` the reference taken at ``pac_sfd``.

A sample ``n`` is a finger sample when it is not dropped, ``u(n) >= 0`` and ``u(n) mod 16 < 8``. It belongs to finger ``f = u(n) mod 16``, pulse ``j = u(n) >> 4`` and coded bit ``i = j >> b``.

Combiner and soft value
~~~~~~~~~~~~~~~~~~~~~~~

With ``y(n)`` the derotated sample (8-bit signed parts of ``fe_i`` and ``fe_q``), the combiner output of coded bit ``i`` is the exact complex sum over its finger samples

.. code-block:: text

    Z_i = sum of y(n) * conj(W_f)
    Re  = y_re*W_re + y_im*W_im
    Im  = y_im*W_re - y_re*W_im

``Z_i`` fits in 25 bits per part. Coded bit ``i`` is complete at its end sample, the first sample that is not dropped and has ``u(n) >= 16*Nb*(i + 1) - 8``. Its soft value is

.. code-block:: text

    c_i = clamp(Re(Z_i) >> sh, -8, 7)

a 4-bit two's-complement value. A positive ``Re(Z_i)`` means a +1 burst, which is coded bit 0. ``c_i`` stands for the interval from ``c_i`` to ``c_i + 1`` soft-bit steps, so the scale is symmetric about -1/2. Coded bits ``2t`` and ``2t + 1`` form trellis step ``t`` (``a[t]`` and ``b[t]`` of the frame format), which is handed to the decoder within 8 cycles after the end sample of coded bit ``2t + 1`` was on ``fe_i``.

The unit makes coded bits from coded bit 0 on until the decoder has the number of steps ``T`` (see Length, CRC and buffer) and step ``T - 1`` has been handed over. Until ``T`` is known it keeps making steps past the end of a short payload, and the decoder ignores them.

Carrier tracking
~~~~~~~~~~~~~~~~

The decision of coded bit ``i`` is ``d_i = +1`` when ``Re(Z_i) >= 0`` and ``-1`` otherwise. The coded bits are grouped so that a group spans at least four pulses, ``G = max(4 >> b, 1)`` coded bits from coded bit 0 on. Group ``g`` has the error vector

.. code-block:: text

    D_g = sum over the coded bits i of group g of d_i * Z_i

which is exact in 27 bits per part. When ``TRK`` is set and ``D_g`` is not zero, the unit sends one tracking event, normalised to 31 bits:

.. code-block:: text

    m  = |Re(D_g)| OR |Im(D_g)|          (bitwise)
    w  = number of bits of m
    pld_trk_re = Re(D_g) * 2^(30 - w),  pld_trk_im = Im(D_g) * 2^(30 - w)

``pld_trk_index = n_g + TRN_EVENT_LEAD`` (384), where ``n_g`` is the end sample of the last coded bit of the group. The event is sent within 12 cycles after ``n_g`` was on ``fe_i``, which is more than 100 cycles before sample ``pld_trk_index`` reaches the pins. The angle of ``D_g`` is the carrier phase of the payload against the preamble CIR, and the front end applies it as it does the STS block errors (see the front-end specification, Carrier tracking).

A group sends an event only when all its coded bits lie below ``2*T``, where ``T = 30``, the smallest payload, is taken until the length octet has been decoded. Noise past the end of a short payload therefore never moves the carrier. The groups between coded bit 60 and the decoding of the length octet send no event.

Decoder interface
-----------------

The decoder ``trn_pld_vit`` is driven by the rest of the unit with these signals. It has no backpressure, and every signal is registered on the side that drives it.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``pld_vit_start``
     - 1
     - to decoder
     - One-cycle pulse before the first step of an attempt. It clears the decoder
   * - ``pld_vit_stop``
     - 1
     - to decoder
     - One-cycle pulse that abandons the attempt. No further bit or ``vit_done`` follows, and the decoder is idle within 8 cycles
   * - ``pld_vit_valid``, ``pld_vit_soft_a``, ``pld_vit_soft_b``
     - 1, 4, 4
     - to decoder
     - Trellis step ``t``, soft values ``c_2t`` and ``c_2t+1``. Steps come in order from step 0 and at least 10 cycles apart
   * - ``pld_vit_end_valid``, ``pld_vit_end_steps``
     - 1, 11
     - to decoder
     - One-cycle pulse with ``T``, the number of steps including the six tail steps. It can come after step ``T`` has been handed over, but never later than 64 steps after it. The decoder ignores every step from ``T`` on and traces back from state zero at step ``T``
   * - ``vit_bit_valid``, ``vit_bit``
     - 1, 1
     - from decoder
     - Decoded input bit ``u[t]``, in order from ``t = 0`` to ``T - 7``. The tail bits are not given
   * - ``vit_done``
     - 1
     - from decoder
     - One-cycle pulse after the last decoded bit

The decoder gives bit ``u[t]`` once the windowed traceback has passed it, so the length octet is known about 70 steps after the payload starts. For a short payload that is after step ``T``. The survivors of the last 128 steps stay in the register file, so the final traceback from step ``T`` still finds them.

Viterbi decoder
---------------

Length, CRC and buffer
----------------------

The decoded bits form octets, most significant bit first. Octet 0 is the length octet ``N``, octets 1 to ``N`` are the data octets, and octets ``N + 1`` and ``N + 2`` are the received CRC, high octet first.

Length
~~~~~~

When the eighth decoded bit arrives, the unit raises ``pld_length_valid`` with ``pld_length = N`` for one cycle, within 4 cycles after ``vit_bit_valid``. ``pld_length`` holds its value until the next ``seq_start``.

- When ``N > 127``, ``pld_error`` with ``pld_error_code = TRN_ERR_LENGTH`` is raised in the same cycle, the decoder gets ``pld_vit_stop``, and the unit makes no further soft bit, tracking event, octet or output in the attempt.
- Otherwise the decoder gets ``pld_vit_end_valid`` with ``T = 8*(N + 3) + 6`` in the same cycle.

CRC
~~~

The CRC register ``C`` starts at 0xFFFF. Every decoded bit ``x`` of octets 0 to ``N`` updates it:

.. code-block:: text

    fb = C[15] XOR x
    C  = ((C << 1) mod 2^16) XOR (0x1021 when fb = 1, else 0)

With ``R`` the received CRC, the last decoded bit (``t = 8*(N + 3) - 1``) ends the payload. Within 4 cycles after that bit, the unit raises ``pld_done`` when ``C = R``, or ``pld_error`` with ``pld_error_code = TRN_ERR_CRC`` otherwise, for one cycle. Exactly one of ``pld_done`` and ``pld_error`` is raised in an attempt that decodes its length octet, and neither in one that does not.

Buffer
~~~~~~

The payload buffer is 32 words of 32 bits in flops. Data octet ``k`` (octet ``k + 1``, ``k`` from 0 to ``N - 1``) is written to byte ``k mod 4`` of word ``k >> 2``, with byte 0 in bits [7:0]. Writing byte 0 of a word clears its other three bytes, so the octets past ``N`` in the last word read as zero. Words past the payload keep what an earlier attempt left there, and the report writer never reads them.

``pld_rd_data`` is word ``seq_pld_rd_addr`` of the cycle before, for any address and in any state. The buffer is not cleared by ``seq_start`` or ``seq_stop``, so the octets of an attempt stay readable from its ``pld_done`` until the octets of the next payload are written.

Status
~~~~~~

``pld_status`` is the value of ``PLD_STATUS`` (see the interface specification, Registers). ``seq_start`` clears it, and it holds its value after the attempt ends.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Set by
   * - ``LENGTH``
     - [7:0]
     - ``pld_length``
   * - ``LENGTH_VALID``
     - [8]
     - ``pld_length_valid``
   * - ``DONE``
     - [9]
     - ``pld_done``
   * - ``LENGTH_ERROR``
     - [10]
     - ``pld_error`` with ``TRN_ERR_LENGTH``
   * - ``CRC_ERROR``
     - [11]
     - ``pld_error`` with ``TRN_ERR_CRC``
   * - ``SHIFT``
     - [20:16]
     - ``sh`` of the attempt, once the weights are formed

Accumulator read port
---------------------

The unit reads the fingers with ``pld_rd_req`` and ``pld_rd_tap`` (a multiple of 8). The accumulator takes the request under the rules of a first-path request, at a lower priority: in a cycle in which the pipeline uses no bank, no first-path request is taken and no payload request is outstanding. It answers 3 cycles after it took the request with ``pac_pld_rd_valid`` and the eight taps on ``pac_rd_data``, the same bus as the first-path data. A window request is taken only in a cycle in which neither of the two is taken. The uncorrectable-word flag of a payload read is ignored, because the first-path unit has already read every tap of the same set in the attempt and the accumulator has ended the attempt on such a word. A corrected word counts in ``pac_corrected`` as for any read.

The unit raises its first request in the cycle after ``fpt_pre_valid`` and the second after the first is answered. It holds each request until its valid pulse.

Stop, start and reset
---------------------

``seq_start`` clears the attempt state, the status and ``pld_length``, and the unit waits for ``pac_sfd``. A read that is outstanding at ``seq_start`` or ``seq_stop`` is completed and its data ignored. ``seq_stop`` ends the attempt in the next cycle: no further soft bit, tracking event or output pulse follows, and the decoder gets ``pld_vit_stop``. The buffer and the status keep their values. When ``seq_stop`` and ``seq_start`` come in one cycle, the new attempt starts.

While ``rst_n`` is low every output is low or zero, the buffer reads as zero and the unit is idle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1 each
     - Clock and synchronized active-low reset
   * - ``seq_start``, ``seq_stop``
     - in
     - 1 each
     - Attempt control
   * - ``cfg_frame_pld_en``, ``cfg_frame_pld_burst``
     - in
     - 1, 3
     - Payload enable and burst code
   * - ``cfg_frame_l``, ``cfg_frame_s16``, ``cfg_frame_sts_blocks``
     - in
     - 7, 1, 6
     - Frame fields for ``P`` and ``K``
   * - ``cfg_pld_trk_en``, ``cfg_pld_soft_shift``
     - in
     - 1, 4
     - Fields of ``PLD_CFG``
   * - ``fe_i``, ``fe_q``, ``fe_index``
     - in
     - 24, 24, 32
     - Derotated samples
   * - ``fe_slip_valid``, ``fe_slip_late``, ``fe_slip_index``
     - in
     - 1, 1, 32
     - Drift slip
   * - ``pac_sfd``, ``pac_sfd_index``
     - in
     - 1, 32
     - SFD event and the start of the SFD pass
   * - ``fpt_pre_valid``, ``fpt_fp``
     - in
     - 1, 16
     - Preamble first path found
   * - ``pld_rd_req``, ``pld_rd_tap``
     - out
     - 1, 10
     - CIR read request
   * - ``pac_pld_rd_valid``, ``pac_rd_data``
     - in
     - 1, 448
     - CIR read data, tap ``pld_rd_tap + k`` in bits ``[56k+55:56k]``, in-phase in the low 28 bits
   * - ``pld_trk_valid``, ``pld_trk_re``, ``pld_trk_im``, ``pld_trk_index``
     - out
     - 1, 32, 32, 32
     - Tracking error event
   * - ``pld_length_valid``, ``pld_length``
     - out
     - 1, 8
     - Length octet decoded
   * - ``pld_done``, ``pld_error``, ``pld_error_code``
     - out
     - 1, 1, 4
     - Outcome of the payload
   * - ``seq_pld_rd_addr``, ``pld_rd_data``
     - in, out
     - 5, 32
     - Buffer read port
   * - ``pld_status``
     - out
     - 32
     - ``PLD_STATUS``
