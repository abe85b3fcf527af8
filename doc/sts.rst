Sequence unit
=============

The sequence unit ``trn_sts`` correlates the scrambled timestamp sequence (STS) with its own copy of the pulse polarities and builds the STS channel impulse response (CIR), 256 complex taps centred on the preamble peak path. An iterative AES-128 core makes the polarities in counter mode from the start of the attempt. The window takes the derotated samples of the front end, three per cycle, and adds each sample with the sign of every pulse whose window covers it. It also sends one carrier tracking error per 128-pulse block and tells the front end where the middle STS pulse lies.

Every rule below is written per sample, with the sample index ``n`` of the design specification. All index differences are signed 32-bit values. ``>>`` is an arithmetic shift right (floor division by a power of two), and ``sat20(v)`` clips ``v`` to ``[-2^19, 2^19 - 1]``.

Configuration
-------------

The unit registers its configuration at ``seq_start`` and derives these values from it.

.. list-table::
   :header-rows: 1

   * - Value
     - Rule
   * - ``S``
     - 16 when ``cfg_frame_s16`` is set, else 4
   * - ``B``
     - ``cfg_frame_sts_blocks`` raised to 8 if smaller and lowered to 32 if larger
   * - ``K``
     - ``128*B``, the number of STS pulses
   * - ``KEY``, ``V``
     - ``cfg_sts_key`` and ``cfg_sts_counter``, 128 bits each, byte 0 in bits [127:120]
   * - ``FRESH``
     - ``cfg_sts_fresh``
   * - ``TRK``
     - ``cfg_sts_trk_en`` (``STS_CFG.TRK_EN``)

Polarities
----------

Block ``b`` (0 to ``B - 1``) is ``AES-128(KEY, (V + b) mod 2^128)``, where the 128-bit vectors are read as big-endian integers, so byte 0 is the most significant. Pulse ``k = 128*b + i`` has polarity ``p(k) = +1`` when bit ``127 - i`` of block ``b`` is one and ``p(k) = -1`` when it is zero. This is the bit order of the frame format specification. Outside ``0 <= k < K`` there is no pulse, and ``p(k) = 0``.

The AES core computes one round per cycle and expands the round keys as it goes, so a block is ready 11 cycles after it starts. It starts at ``seq_start`` with block 0 and then block 1, into two 128-bit polarity buffers. Block ``b + 2`` replaces block ``b`` as soon as the last pulse of block ``b`` has entered the polarity shift register (see Window). A block is needed 683 cycles after the block before it, so every block is ready long before its first pulse. A bound assertion checks that no pulse is taken from a buffer that is not ready.

Window
------

Reference
~~~~~~~~~

The window is placed by the first ``pac_sfd`` of the attempt. In that cycle the unit takes ``s = pac_sfd_index``, ``q = pac_peak_tap`` and ``d = pac_slip_pending`` (two's complement, -2 to 1), the pass start, the preamble peak tap and the pending slip of the last SFD symbol's pass after its commit, which holds no slip at or after ``s``. The peak path of that symbol's last code chip is centred on sample ``s + q + d``, and STS chip 0 follows it by ``2*S + 1024`` samples (see the first-path specification, Timestamp). The peak path of STS pulse 0 is therefore expected at sample

.. code-block:: text

    R = s + q + d + 2*S + 1024

Drift slips
~~~~~~~~~~~

Every ``fe_slip_valid`` event of the attempt with index ``X = fe_slip_index`` and ``X - s >= 0`` moves the window, whether it comes before or after ``pac_sfd``. Slips before ``s`` are already contained in ``s`` and ``d``. With ``late(n)`` and ``early(n)`` the number of late and early slips with ``s <= X <= n``, sample ``n`` has the window position

.. code-block:: text

    v(n) = n - R - late(n) + early(n)

A late slip at ``X`` gives sample ``X`` the same position as sample ``X - 1``. Sample ``X`` is then dropped, that is, it is not accumulated. An early slip at ``X`` advances the position by two, so position ``v(X) - 1`` gets no sample. The unit remembers the last two slip events before ``pac_sfd``. The front end keeps slips at least five samples apart, and a real carrier offset makes them thousands of samples apart, so two is always enough.

Taps and accumulation
~~~~~~~~~~~~~~~~~~~~~

Tap ``t`` (0 to 255) for pulse ``k`` covers position ``16*k + t - 128``, so tap 128 holds the preamble peak path. A sample ``n`` is accumulated when it is not dropped and ``-128 <= v(n) <= 16*(K - 1) + 127``. With ``v = v(n)``, the row ``r = v mod 16`` (in 0 to 15) and ``k0 = (v + 128) >> 4``, it is added to the 16 taps of row ``r``:

.. code-block:: text

    for c = 0 .. 15:
        k = k0 - c
        if 0 <= k < K:
            A_re(16*c + r) = sat20(A_re(16*c + r) + p(k) * y_re(n))
            A_im(16*c + r) = sat20(A_im(16*c + r) + p(k) * y_im(n))

``y_re(n)`` and ``y_im(n)`` are the 8-bit signed lanes of ``fe_i`` and ``fe_q`` for sample ``n``, the same derotated samples that the matched filter takes. Tap ``16*c + r`` is column ``c`` of row ``r``. Each tap receives at most one term per sample and its terms in increasing sample order, so the saturated result is defined exactly. The sum of a tap is exact unless ``sat20`` clipped one of its terms, which sets ``sts_saturated``. Because ``fe_i`` and ``fe_q`` lie within ``[-127, 127]`` and a tap takes at most one term per pulse, a tap stays within ``127 * 4,096 = 520,192``, below ``2^19 - 1``, so no frame sets ``sts_saturated`` (``STS_STATUS.SATURATED``).

In the cycle after ``pac_sfd`` every tap is cleared and ``sts_saturated`` is cleared, so the window holds nothing of an earlier attempt. The taps are not cleared at ``seq_start``. An attempt that ends before its SFD therefore leaves the last STS CIR readable, which keeps a held CIR intact while the next attempt searches.

The first sample of the window, position -128, must be on ``fe_i`` at least 4 cycles after ``pac_sfd``. The accumulator declares the SFD soon after the peak taps of the last SFD symbol, and the window starts about 900 samples after them, so the margin is about 280 cycles. A bound assertion checks it.

Three consecutive samples always fall into three different rows, because a cycle spans at most four positions. The unit therefore makes 48 complex sign-weighted additions per cycle, 16 for each sample.

End of the window
~~~~~~~~~~~~~~~~~

The window ends with the first sample that is not dropped and whose position is at least ``16*(K - 1) + 127``. When an early slip skips that position, the ending sample lies one position beyond the window and is not added. ``sts_done`` is raised for one cycle within 8 cycles after that sample was on ``fe_i``, and from then on the taps are final. ``sts_saturated`` is valid from ``sts_done`` on and holds until the next ``pac_sfd``.

Origin for the timestamp
~~~~~~~~~~~~~~~~~~~~~~~~

``sts_origin`` tells the first-path unit where tap 0 of pulse 0 lies. With ``n0`` the first sample that is not dropped and has ``v(n0) >= 0``,

.. code-block:: text

    sts_origin = R - 128 + late(n0) - early(n0) - s

as a 12-bit unsigned value (``R - s`` lies between 1,032 and 2,079). It is valid from ``sts_done`` until the next ``pac_sfd``.

Drift for the timestamp
~~~~~~~~~~~~~~~~~~~~~~~

The slips keep the window aligned to the signal to within a fraction of a sample, and that fraction moves during the STS at the sample clock drift. The STS CIR therefore sits at the mean fraction over its pulses, while the timestamp marks pulse 0. The unit collects the drift events of the front end (``fe_drift_valid``, ``fe_drift_frac``, ``fe_drift_index``, one per accumulator pass start, see the front end specification) that fall within the paths of the pulses. An event with ``X = fe_drift_index`` is counted when

.. code-block:: text

    0 <= X - R <= 16*(K - 1)

and the unit keeps

.. code-block:: text

    sts_drift_count = number of counted events
    sts_drift_sum   = sum of fe_drift_frac over the counted events     (signed, modulo 2^32)
    sts_drift_ref   = fe_drift_frac of the first counted event, 0 when none

Every counted event comes after ``pac_sfd``, because sample ``R`` follows the first window sample, and before the end of the window. The three values are cleared with the taps in the cycle after ``pac_sfd``, and they are valid from ``sts_done`` until the next ``pac_sfd``. ``seq_stop`` ends the counting. The first counted event lies up to ``P`` samples after the path of pulse 0, so the reference is late by the drift over at most ``P`` samples, about 2.6 time base units at 40 ppm.

Carrier tracking
----------------

The centre tap (tap 128, row 0, column 8) takes pulse ``k = v >> 4`` from every accumulated sample with ``v mod 16 = 0``. Its block sums are kept exactly, apart from the saturating tap. Block ``b`` ends at the first sample ``n_b`` that is not dropped and has ``v(n_b) >= 16*(128*b + 127)``, and its partial sum is

.. code-block:: text

    P_b = sum of p(k) * y(n) over the accumulated samples with v(n) mod 16 = 0,
          k = v(n) >> 4 in 128*b .. 128*b + 127, and n <= n_b

The running sum ``C_b`` is the sum of ``P_0`` to ``P_{b-1}`` (``C_0 = 0``). For every block ``b`` from 1 to ``B - 1`` the unit sends, when ``TRK`` is set, one tracking event with the error vector ``P_b * conj(C_b)``:

.. code-block:: text

    e_re = P_b_re * C_b_re + P_b_im * C_b_im
    e_im = P_b_im * C_b_re - P_b_re * C_b_im

normalised to 31 bits as the accumulator does it:

.. code-block:: text

    m  = |e_re| OR |e_im|          (bitwise)
    w  = number of bits of m (0 when m = 0)
    sh = max(w - 30, 0)
    sts_trk_re = e_re >> sh,  sts_trk_im = e_im >> sh

``sts_trk_index = n_b + TRN_EVENT_LEAD`` (384). The event is sent within 10 cycles after ``n_b`` was on ``fe_i``, which is more than 100 cycles before sample ``sts_trk_index`` reaches the pins. ``P_b`` fits in 16 bits and ``C_b`` in 20 bits plus sign, and ``e_re`` and ``e_im`` are exact. The front end drops an event whose vector is zero.

Middle pulse
------------

The middle pulse is the first sample ``x`` that is not dropped and has ``v(x) >= 8*K``, the peak path of pulse ``K/2``. The front end needs the request long before that sample, so ``sts_mid_valid`` is sent once per attempt, for the first sample ``n`` that is not dropped and has ``v(n) >= 8*K - 2048``, with

.. code-block:: text

    sts_mid_index = n + 2048

within 8 cycles after ``n`` was on ``fe_i``, which is about 680 cycles before the sample reaches the front end. The request carries the slips up to ``n - 1``. The front end moves the index by every slip from sample ``n`` on (see the front end specification, Phase capture), which gives ``x`` exactly. An early slip at ``n`` itself makes ``v(n) = 8*K - 2047``, and the front end then moves the index back to ``n + 2047``.

Key and counter
---------------

The sequencer copies ``STS_KEY*``, ``STS_COUNTER*`` and the fresh flag into ``cfg_sts_key``, ``cfg_sts_counter`` and ``cfg_sts_fresh`` at every arm, and the AES core runs from that copy only. A register write during the attempt never changes the sequence being checked.

The fresh flag is set by writing one to ``STS_COMMIT.COMMIT``. At the ``pac_sfd`` of an attempt the unit raises ``sts_key_used`` for one cycle. The sequencer then clears the fresh flag, unless ``STS_COMMIT`` was written since the arm of this attempt (a write in the cycle of the arm counts as later). A commit in the same cycle as ``sts_key_used`` leaves the flag set. An attempt that ends before its SFD leaves the flag as it was, so the next attempt can still use the set. The set is spent at the SFD because the window is built from the SFD on, and before it no result of the sequence can leave the block. An attempt on the STS or the payload of another frame, which reaches coherent start and then ends in an SFD timeout, therefore leaves a set that the host committed for the next frame unused.

``sts_stale`` is the inverse of ``FRESH`` and holds from the cycle after ``seq_start`` until the next ``seq_start``. The window is built as usual for a stale attempt. The first-path unit turns ``sts_stale`` into the STS quality error, because a sequence that was already used must never be accepted again.

Read ports
----------

Both read ports read the taps as they are. A read is served only while the window is not accumulating, that is outside the interval from ``pac_sfd`` to ``sts_done`` or ``seq_stop``. A request made during that interval waits.

.. list-table::
   :header-rows: 1

   * - Port
     - Request
     - Data
   * - First path
     - ``fpt_sts_rd_req`` with ``fpt_sts_rd_row`` (4 bits)
     - ``sts_rd_valid`` with ``sts_rd_data`` (640 bits), column ``c`` (tap ``16*row + c``) in bits ``[40c+39:40c]``
   * - Register window
     - ``seq_sts_win_req`` with ``seq_sts_win_tap`` (8 bits)
     - ``sts_win_valid`` with ``sts_win_data`` (40 bits)

A tap is 40 bits, the in-phase part in bits [19:0] and the quadrature part in bits [39:20], both signed. A request is held until its valid pulse. That cycle ends it, and a request that is high in the next cycle is a new one. The valid pulse comes 2 cycles after a request is taken. ``seq_stop`` and ``seq_start`` withdraw a first-path request, which the first-path unit lowers in the next cycle, and a withdrawn request gets no valid pulse. When both ports request in the same cycle, the first-path read is taken first. A valid pulse with no request outstanding cannot occur.

The register window at 0x1000 serves word ``w = (paddr - 0x1000) >> 2``, the in-phase part of tap ``w >> 1`` when ``w`` is even and its quadrature part when odd, sign-extended to 32 bits (see the interface specification, Read windows).

Stop, start and reset
---------------------

``seq_start`` starts the attempt state: the configuration copy, the AES core from block 0, the slip record, and a window that waits for ``pac_sfd``. It does not clear the taps.

``seq_stop`` ends the attempt in the next cycle. From then on no tracking or middle-pulse event is sent, ``sts_done`` is not raised, and the AES core stops. The taps keep the partial window, which the register window can read. They keep exactly the samples that were on ``fe_i`` up to cycle ``E - 2``, where ``E`` is the outcome cycle and ``seq_stop`` is high in ``E + 1``. A ``seq_stop`` and a ``seq_start`` in the same cycle start the new attempt.

While ``rst_n`` is low every tap is zero, every output is low or zero, and the unit is idle.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0B4
     - ``STS_CFG``
     - RW
     - 0x00000001
     - ``TRK_EN`` [0], send the block tracking events
   * - 0x0FC
     - ``STS_STATUS``
     - RO
     - 0x00000000
     - ``FRESH`` [0] the key and counter set is fresh, ``DONE`` [1] the STS CIR is final, ``SATURATED`` [2] ``sts_saturated``, ``STALE`` [3] ``sts_stale``

``STS_STATUS.DONE`` is set by ``sts_done`` and cleared by ``pac_sfd``. ``STS_LIMITS`` and ``PATH_LIMIT`` hold the limits of the cross-check in the first-path unit.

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
   * - ``cfg_frame_s16``, ``cfg_frame_sts_blocks``, ``cfg_sts_trk_en``
     - in
     - 1, 6, 1
     - Configuration
   * - ``cfg_sts_key``, ``cfg_sts_counter``, ``cfg_sts_fresh``
     - in
     - 128, 128, 1
     - Key and counter copy
   * - ``fe_i``, ``fe_q``, ``fe_index``
     - in
     - 24, 24, 32
     - Derotated samples
   * - ``fe_slip_valid``, ``fe_slip_late``, ``fe_slip_index``
     - in
     - 1, 1, 32
     - Drift slip
   * - ``fe_drift_valid``, ``fe_drift_frac``, ``fe_drift_index``
     - in
     - 1, 16, 32
     - Drift fraction at a pass start
   * - ``pac_sfd``, ``pac_sfd_index``, ``pac_peak_tap``, ``pac_slip_pending``
     - in
     - 1, 32, 10, 2
     - SFD event and the window reference
   * - ``fpt_sts_rd_req``, ``fpt_sts_rd_row``
     - in
     - 1, 4
     - Row read request
   * - ``seq_sts_win_req``, ``seq_sts_win_tap``
     - in
     - 1, 8
     - Tap read request
   * - ``sts_trk_valid``, ``sts_trk_re``, ``sts_trk_im``, ``sts_trk_index``
     - out
     - 1, 32, 32, 32
     - Tracking error event
   * - ``sts_mid_valid``, ``sts_mid_index``
     - out
     - 1, 32
     - Middle pulse sample
   * - ``sts_key_used``
     - out
     - 1
     - The copy of this attempt was used
   * - ``sts_done``, ``sts_saturated``, ``sts_stale``
     - out
     - 1 each
     - Window final, saturation, stale key
   * - ``sts_origin``
     - out
     - 12
     - Samples from ``pac_sfd_index`` to tap 0 of pulse 0
   * - ``sts_drift_ref``, ``sts_drift_sum``, ``sts_drift_count``
     - out
     - 16, 32, 16
     - Drift fraction at the first counted event, the sum and the number of counted events
   * - ``sts_rd_valid``, ``sts_rd_data``
     - out
     - 1, 640
     - Row read data
   * - ``sts_win_valid``, ``sts_win_data``
     - out
     - 1, 40
     - Tap read data

The unit takes neither ``acq_coh_start`` nor ``seq_cir_hold``. The key is spent at ``pac_sfd``, and the window is built only from the SFD on, so neither the coherent start nor a held CIR changes what the unit does.

Implementation notes
--------------------

The window is 512 registers of 20 bits. Each of the three lanes has its own row multiplexer and 16 complex adders, which write back into the row of their sample in the same cycle, so no row is read while a write to it is in flight. The polarity shift register holds the 17 pulses that the three samples of one cycle can need, and the signs are applied to the samples a stage before the adders. The read ports have their own multiplexer, which gathers 16 consecutive taps, one from each row. They wait while the window accumulates, so that a read never returns a window in the middle of an update.

Positions are computed from ``fe_index`` with one 32-bit subtraction per cycle, and the slip offset moves by one per slip. The tracking product takes four 17 x 21 multiplies in one stage and the normalisation two more.
