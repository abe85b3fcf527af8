Payload
=======

The payload unit ``trn_pld`` turns the pulse bursts that follow the STS into soft bits, decodes them with a K = 7 Viterbi decoder, checks the length octet and the CRC, and keeps the decoded octets for the report packet. The frame format specification defines the payload as sent.

The unit combines every payload pulse over eight fingers, taps of the preamble CIR around its first path, which it reads through the accumulator read port while the STS runs. It finds the payload pulses by the same sample positions and drift slips as the sequence unit, so a payload stays aligned at any carrier offset in range. Each coded bit gives one 4-bit soft value, and each pair of soft values is one trellis step of the decoder. The decoded bits are grouped into octets, the first of which is the length octet. The CRC is computed as the octets arrive, and the data octets are written to the payload buffer, which the report writer of the sequencer reads.

Every rule below is written per sample, with the sample index ``n`` of the design specification. Index differences are signed 32-bit values, ``>>`` is an arithmetic shift right (floor division by a power of two), and ``clamp(v, a, b)`` limits ``v`` to ``[a, b]``.

Configuration
-------------

The unit registers its configuration at ``seq_start``. With ``PLD_EN`` clear it stays idle for the whole attempt. It then makes no read, sends no event and raises none of its outputs.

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

With a noise of ``sigma`` per rail on the samples, the noise of ``Re(Z_i)`` below is ``sigma * sqrt(Nb * E)``, so ``sh`` keeps the soft bits at about the same noise level for every burst length and channel, between ``sigma / (1.41 * 2^SHIFT)`` and ``1.41 * sigma / 2^SHIFT`` soft-bit steps depending on the rounding of ``e`` and of the halving. ``SHIFT`` sets that level. With the reset value 3, a noise of 16 per rail lies between 1.4 and 2.8 steps.

Pulse positions
~~~~~~~~~~~~~~~

The unit takes ``s = pac_sfd_index`` at the first ``pac_sfd`` of the attempt and counts the drift slips exactly as the sequence unit does (see the sequence unit specification, Drift slips). Every ``fe_slip_valid`` event of the attempt with ``X - s >= 0`` counts, also one that came before ``pac_sfd``. A late slip at ``X`` drops sample ``X``, and an early slip at ``X`` skips one position. With ``late(n)`` and ``early(n)`` the numbers of late and early slips with ``s <= X <= n``, sample ``n`` has the payload position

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

a 4-bit two's-complement value. A positive ``Re(Z_i)`` means a +1 burst, which is coded bit 0. ``c_i`` stands for the interval from ``c_i`` to ``c_i + 1`` soft-bit steps, so the scale is symmetric about -1/2. Coded bits ``2t`` and ``2t + 1`` form trellis step ``t`` (``a[t]`` and ``b[t]`` of the frame format).

The unit makes coded bits from coded bit 0 on, two for every step that it hands to the decoder (see Decoder interface).

Carrier tracking
~~~~~~~~~~~~~~~~

The decision of coded bit ``i`` is ``d_i = +1`` when ``Re(Z_i) >= 0`` and ``-1`` otherwise. The coded bits are grouped so that a group spans at least eight pulses, ``G = max(8 >> b, 1)`` coded bits from coded bit 0 on. A group thus covers at least 128 samples, and with the lead below at most three events wait in the front end, which holds four. Group ``g`` has the error vector

.. code-block:: text

    D_g = sum over the coded bits i of group g of d_i * Z_i

which is exact in 27 bits per part. When ``TRK`` is set and ``D_g`` is not zero, the unit sends one tracking event, normalised to 31 bits:

.. code-block:: text

    m  = |Re(D_g)| OR |Im(D_g)|          (bitwise)
    w  = number of bits of m
    pld_trk_re = Re(D_g) * 2^(30 - w),  pld_trk_im = Im(D_g) * 2^(30 - w)

``pld_trk_index = n_g + TRN_EVENT_LEAD`` (384), where ``n_g`` is the end sample of the last coded bit of the group. The event is sent within 16 cycles after ``n_g`` was on ``fe_i``, which is more than 100 cycles before sample ``pld_trk_index`` reaches the pins. The angle of ``D_g`` is the carrier phase of the payload against the preamble CIR, and the front end applies it as it does the STS block errors (see the front-end specification, Carrier tracking).

A group sends an event only when all its coded bits lie below 60, or all lie from 160 on and below ``2*T``. The shortest payload has ``T = 30`` steps, and the length octet is always known before coded bit 160 is made (see Decoder interface), so noise past the end of a payload never moves the carrier. The groups from coded bit 60 to 159 send no event whatever the length, which keeps the events independent of the decoder timing.

Decoder interface
-----------------

The rest of the unit drives the decoder through the ports listed under Viterbi decoder. It raises ``vit_start`` in the cycle after ``seq_start`` when ``PLD_EN`` is set, and ``vit_stop`` in the cycle after ``seq_stop`` or with the length error. Trellis step ``t`` is one ``vit_soft_valid`` pulse with ``vit_soft_a = c_2t`` and ``vit_soft_b = c_2t+1``, sent within 10 cycles after the end sample of coded bit ``2t + 1`` was on ``fe_i``. A step spans 32 positions. With the slips of any carrier offset in range, thousands of samples apart, that is at least 31 samples, so two steps are at least 10 cycles apart. Even at the highest slip rate of the front end, one early slip every five samples, a step spans at least 26 samples and two steps are at least 8 cycles apart, as the decoder needs.

The unit hands over the steps in order from step 0. It stops once ``T``, the number of steps of the payload (see Length), is known and at least ``max(T, 64)`` steps have been handed over, and it never hands over more than 1,046 steps, the longest payload. The decoder needs step 63 for its first block even when the payload is shorter, and it ignores the steps past the end. ``vit_end_valid`` with ``vit_end_step = T - 1`` is raised in the cycle of ``pld_length_valid``, one cycle after the last bit of the length octet left the decoder, which is long before the soft pair of step 79.

Viterbi decoder
---------------

The decoder ``trn_pld_vit`` takes one pair of soft values per trellis step and runs 64 add-compare-select (ACS) units, one step per cycle. Path metrics are 10-bit modulo values and are never normalised. The 64 decisions of every step go to a 128 x 64 register file, one word per step. The decoder releases the input bits in blocks of 16 steps by a traceback that starts 63 steps after the first step of the block, from the state with the smallest path metric. The bits after the last such block come from a final traceback that starts in state zero at the end step, because the tail terminates the code there.

Ports
~~~~~

Every port is synchronous to ``clk``, and ``rst_n`` is the active-low asynchronous reset. A pulse is high for one cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``vit_start``
     - in
     - 1
     - Pulse. Clears the decoder and starts the decode of an attempt. It wins over ``vit_stop`` in the same cycle.
   * - ``vit_stop``
     - in
     - 1
     - Pulse. Ends the decode. From the next cycle on the decoder releases no bit and ignores every input until the next ``vit_start``.
   * - ``vit_soft_valid``
     - in
     - 1
     - Pulse. One soft pair, that is one trellis step. The first pair after ``vit_start`` is step 0.
   * - ``vit_soft_a``, ``vit_soft_b``
     - in
     - 4 each
     - Soft values of the coded bits ``a[t]`` and ``b[t]`` of the step, two's complement from -8 to +7. A positive value means coded bit 0, that is a +1 pulse.
   * - ``vit_end_valid``
     - in
     - 1
     - Pulse. The end step is known. Only the first pulse of an attempt is taken.
   * - ``vit_end_step``
     - in
     - 11
     - The end step ``E``, the index of the last trellis step of the payload, ``8*(N + 3) + 5`` for length octet ``N``. It is read with ``vit_end_valid``.
   * - ``vit_bit_valid``
     - out
     - 1
     - Pulse. A decoded bit.
   * - ``vit_bit``
     - out
     - 1
     - The decoded input bit ``u[t]``. Bits leave in order from ``u[0]``, the most significant bit of the length octet.
   * - ``vit_bit_last``
     - out
     - 1
     - High with the last bit, ``u[E - 6]``. The six tail bits are not released.

You start a decode with ``vit_start``, hand over one soft pair per step and give the end step once the length octet is known. The decoder is active from the cycle after ``vit_start`` until its last bit has left or ``vit_stop``. Soft pairs and the end step outside that time are ignored, and so are those in the cycle of ``vit_start`` or ``vit_stop``.

Trellis
~~~~~~~

The encoder of the frame format specification is described by its state, the last six input bits. Before step ``t`` the state is ``s = u[t-1]*32 + u[t-2]*16 + ... + u[t-6]``, so the newest bit is bit 5. Step ``t`` moves state ``s`` with input ``u = u[t]`` to state ``n = u*32 + (s >> 1)``. Each state ``n`` therefore has two predecessors, ``2*(n mod 32) + x`` with ``x`` in {0, 1}, and ``x`` is the bit that leaves the register. The seven-bit word ``r = 2*n + x`` holds ``u[t]`` in bit 6 and ``u[t-6]`` in bit 0, and the branch from predecessor ``x`` into ``n`` carries

.. code-block:: text

    a(n, x) = parity(r & 0o133)
    b(n, x) = parity(r & 0o171)

Both generators have bit 0 set, so the branch with ``x = 1`` carries the complements of the coded bits of the branch with ``x = 0``. The encoder starts in state 0, and the six zero tail bits bring it back to state 0 at step ``E``.

Branch metrics
~~~~~~~~~~~~~~

With the soft values ``ya = vit_soft_a`` and ``yb = vit_soft_b`` of step ``t``, the cost of a coded bit ``c`` is

.. code-block:: text

    cost(y, 0) = 7 - y
    cost(y, 1) = y + 8

which lies in 0 to 15. The branch metric of a branch with coded bits ``(a, b)`` is ``cost(ya, a) + cost(yb, b)``, from 0 to 30. A smaller metric is a better match. Note that a soft value of 0 costs 7 for a coded 0 and 8 for a coded 1.

Path metrics
~~~~~~~~~~~~

Each state has a 10-bit path metric ``M(n)``, kept modulo 1024. At ``vit_start`` state 0 gets 0 and every other state gets 256. Over the first six steps a path from another state therefore costs at least 256, more than any path from state 0 can cost (6 x 30 = 180), so every survivor descends from state 0 as if the other states were forbidden.

Two modulo values ``p`` and ``q`` are compared by the sign of their difference:

.. code-block:: text

    less(p, q) = bit 9 of ((p - q) mod 1024)

This is exact when the true values differ by less than 512. From step 6 on, every state can be reached from the best state of six steps earlier, so the spread of the 64 true metrics is at most 180. Before that, it is at most 256 + 5 x 30 = 406. The two candidates of an ACS differ by at most the spread plus one branch metric, 436, and the best-state search compares metrics whose spread is at most 406. Both stay below 512, so every comparison is exact, and you can model the metrics with unbounded integers and get the same decisions.

Add-compare-select
~~~~~~~~~~~~~~~~~~

For each state ``n`` at step ``t`` the candidates are

.. code-block:: text

    c0 = (M(2*(n mod 32))     + bm(a(n, 0), b(n, 0))) mod 1024
    c1 = (M(2*(n mod 32) + 1) + bm(a(n, 1), b(n, 1))) mod 1024

The decision is ``d[t](n) = less(c1, c0)``, so a tie takes ``x = 0``, and the new metric is ``c1`` when ``d[t](n)`` is set and ``c0`` otherwise. All 64 states are updated together from the metrics of step ``t - 1``.

Survivor memory
~~~~~~~~~~~~~~~

The decisions of step ``t`` are written as one 64-bit word to address ``t mod 128`` of the register file (``trn_rf_128x64``), with ``d[t](n)`` in bit ``n``. The file thus holds the decisions of the last 128 steps. The word of a step is written at the end of the third cycle after its soft pair is on the ports, and a read can return it from the next cycle on.

Traceback
~~~~~~~~~

A traceback from state ``m`` at step ``S`` follows the survivors back:

.. code-block:: text

    state(S) = m
    state(t - 1) = 2*(state(t) mod 32) + d[t](state(t))     for t = S down to F + 1
    u[t] = bit 5 of state(t)                                 for t = L down to F

It reads the words of steps ``S`` down to ``F + 1``, one per cycle, and gathers the bits ``u[F]`` to ``u[L]`` in reverse order. Bits of steps above ``L`` are passed over. A single traceback engine serves every traceback, one at a time.

Regular blocks
~~~~~~~~~~~~~~

Block ``j`` holds steps ``16*j`` to ``16*j + 15`` and has the traceback step ``T_j = 16*j + 63``. When step ``T_j`` has been computed, a tree of modulo comparators finds the state with the smallest path metric after that step. The tree compares pairs with ``less`` and keeps the lower-numbered state when the two metrics are equal, so it returns the lowest-numbered state among those with the smallest metric. It has six levels in three pipeline stages. The block is decoded by a traceback with

.. code-block:: text

    S = T_j,  m = best state after step T_j,  F = 16*j,  L = 16*j + 15

so the newest bit of a block is decided 48 steps behind the start of its traceback and the oldest 63 steps behind it. Block 0 is always decoded this way, at step 63. Block ``j`` from 1 on is decoded this way when ``T_j <= E``.

End of the payload
~~~~~~~~~~~~~~~~~~

With ``J`` regular blocks, the bits from ``u[16*J]`` to ``u[E - 6]`` come from the final traceback, which the tail allows to start in state 0:

.. code-block:: text

    S = E,  m = 0,  F = 16*J,  L = E - 6
    J = 1                              when E < 79
    J = (E - 63) div 16 + 1            otherwise

The final traceback starts once step ``max(E, 63)`` has been computed, the regular traceback of block ``J - 1`` has released its bits and the end step is known. For ``E`` from 79 on it reads 53 or 61 words and releases 48 or 56 bits. For the shortest payloads (``N`` up to 4, ``E`` below 63) block 0 is decoded at step 63, through steps that lie after the payload, and the final traceback releases the remaining 8 to 40 bits.

The length octet leaves the decoder with block 0, so the end step is normally given after the decoder has taken steps beyond ``E``. This is expected. The decisions of those steps are never used, and the decoder ignores every soft pair after step ``max(E, 63)`` once it has the end step. The words the final traceback reads, steps ``16*J + 1`` to ``E``, are always among the last 128 written.

You must give the end step before the soft pair of step 79. The released bits then depend only on the soft pairs and ``E``. A later end step could let block 1 be decoded before the decoder knows that it lies past the end.

Timing
~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Soft pair spacing, smallest
     - 8 cycles (the fastest payload gives 10.7)
   * - ACS steps
     - one per cycle
   * - Soft pair of step ``T_j`` to the first bit of block ``j``
     - 72 cycles
   * - Soft pair of step 63 to the last bit of the length octet
     - 79 cycles
   * - Traceback engine busy per regular block
     - 80 cycles, of at least 128 between blocks
   * - End step, latest
     - before the soft pair of step 79
   * - Final traceback, start to last bit
     - at most 119 cycles
   * - ``vit_stop`` to idle
     - 1 cycle

A block traceback starts 6 cycles after the soft pair of its step ``T_j``. Every traceback releases its bits in consecutive cycles.

Checks
~~~~~~

The bound checker of the decoder asserts the soft pair spacing and the latest end step, that every survivor word is written to the address of its step and in step order, that every read addresses a step among the last 128 written and never the word written in the same cycle, that the traceback engine is idle whenever a block asks for it, and that the reads of a traceback step down by one per cycle. It also follows each traceback from its start, with ``R`` words to read and ``B`` bits to release, and asserts that the reads take cycles 1 to ``R``, that the bits leave in consecutive cycles from ``R + 3`` to ``R + B + 2``, that ``vit_bit_last`` comes only with the last bit of the final traceback and at most 119 cycles after its start, and that the engine is busy 80 cycles per block. The same timing of the traceback engine is proved by ``make formal`` (see the verification guide).

Length, CRC and buffer
----------------------

The decoded bits form octets, most significant bit first. Octet 0 is the length octet ``N``, octets 1 to ``N`` are the data octets, and octets ``N + 1`` and ``N + 2`` are the received CRC, high octet first.

Length
~~~~~~

When the eighth decoded bit arrives, the unit raises ``pld_length_valid`` with ``pld_length = N`` for one cycle, within 2 cycles after its ``vit_bit_valid``. ``pld_length`` holds its value until the next ``seq_start``.

- When ``N > 127``, ``pld_error`` with ``pld_error_code = TRN_ERR_LENGTH`` is raised in the same cycle, the decoder gets ``vit_stop``, and the unit makes no further soft bit, tracking event, octet or output in the attempt.
- Otherwise the payload has ``T = 8*(N + 3) + 6`` steps, and the decoder gets ``vit_end_valid`` with ``vit_end_step = T - 1`` in the same cycle.

CRC
~~~

The CRC register ``C`` starts at 0xFFFF. Every decoded bit ``x`` of octets 0 to ``N`` updates it:

.. code-block:: text

    fb = C[15] XOR x
    C  = ((C << 1) mod 2^16) XOR (0x1021 when fb = 1, else 0)

With ``R`` the received CRC, the last decoded bit (``t = 8*(N + 3) - 1``) ends the payload. Within 4 cycles after that bit, the unit raises ``pld_done`` when ``C = R``, or ``pld_error`` with ``pld_error_code = TRN_ERR_CRC`` otherwise, for one cycle. Exactly one of ``pld_done`` and ``pld_error`` is raised in an attempt that decodes its length octet and is not stopped before its last bit, and neither in any other attempt.

Buffer
~~~~~~

The payload buffer is 32 words of 32 bits in flops. Data octet ``k`` (octet ``k + 1``, ``k`` from 0 to ``N - 1``) is written to byte ``k mod 4`` of word ``k >> 2``, with byte 0 in bits [7:0]. Writing byte 0 of a word clears its other three bytes, so the octets past ``N`` in the last word read as zero. Words past the payload keep what an earlier attempt left there, or an undefined value after reset, and the report writer never reads them.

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

The unit reads the fingers with ``pld_rd_req`` and ``pld_rd_tap`` (a multiple of 8). The accumulator takes the request under the rules of a first-path request, at a lower priority. It is taken in a cycle in which the pipeline uses no bank, no first-path request is taken and no payload request is outstanding. It answers 3 cycles after it took the request with ``pac_pld_rd_valid`` and the eight taps on ``pac_rd_data``, the same bus as the first-path data. A window request is taken only in a cycle in which neither of the two is taken. The uncorrectable-word flag of a payload read is ignored, because the first-path unit has already read every tap of the same set in the attempt and the accumulator has ended the attempt on such a word. A corrected word counts in ``pac_corrected`` as for any read.

The unit raises its first request two cycles after ``fpt_pre_valid`` and the second two cycles after the first is answered. It holds each request until its valid pulse.

Stop, start and reset
---------------------

``seq_start`` clears the attempt state, the status and ``pld_length``, and the unit waits for ``pac_sfd``. A read that is outstanding at ``seq_start`` or ``seq_stop`` is completed and its data ignored. ``seq_stop`` ends the attempt in the next cycle. No further soft bit, tracking event or output pulse follows, and the decoder gets ``vit_stop``. The buffer and the status keep their values. When ``seq_stop`` and ``seq_start`` come in one cycle, the new attempt starts.

While ``rst_n`` is low every output is low or zero and the unit is idle.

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

Implementation notes
--------------------

The position follower works like the one of the sequence unit. It keeps the payload origin plus the slips counted so far in one register, so a lane position is one 32-bit subtraction and one small addition, in two stages. The combiner has four stages after it: weight selection and the end-of-bit compare, four 8 x 8 multiplies per lane, the sum of the three lanes, and the 25-bit accumulator. A cycle spans at most four positions and a coded bit at least 16, so at most one coded bit ends in a cycle and all finger samples of a cycle belong to one pulse. The soft value takes one more stage (shift and clamp) and the step one more. The tracking error takes three stages after the group sum: the magnitude, the leading-one count and the shift.

The weights are formed once per attempt by a small sequential engine that rotates the eight finger taps past one absolute-value circuit, one barrel shifter and two 8 x 8 squares, in 19 cycles after the second read. The buffer and the status are flops, and only the buffer words are not reset, because they hold data that is never read before it is written.
