Preamble accumulator and SFD detector
=====================================

The accumulator ``trn_pac`` keeps the search sums and the coherent preamble CIR in the CIR RAM, decides for every coherent pass whether it is a preamble symbol, detects the SFD and hands the final CIR to the first-path unit. It works on the matched filter outputs of the acquisition unit, three per cycle, and every rule below is written per output index, so you can model it output by output without knowing how the outputs are grouped into cycles.

The CIR RAM is eight single-port banks of 256 words. A read-modify-write pipeline makes three reads and three writes per cycle on three consecutive taps. Its writes trail its reads by ``TRN_RMW_LAT`` (12) cycles, which is 36 taps, so the reads and the writes of a cycle always fall on different banks. Two banks are free in every cycle, and the window read port of the sequencer uses them.

In this document ``output n`` is the matched filter output with index ``n`` (``acq_mf_i``, ``acq_mf_q`` and ``acq_mag`` of lane ``k`` in the cycle where ``acq_mf_index + k = n``). Index arithmetic is modulo ``2^32``, and a comparison ``a < b`` of two indices means that ``a - b`` is negative as a signed 32-bit number. ``y(n)`` is the complex output ``n`` (16-bit signed in-phase and quadrature parts) and ``mag(n)`` its search magnitude (20 bits, unsigned).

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
   * - ``seq_start``, ``seq_arm_index``, ``seq_stop``
     - in
     - 1, 32, 1
     - Attempt control
   * - ``seq_cir_hold``
     - in
     - 1
     - The host holds the committed CIR
   * - ``cfg_frame_l``, ``cfg_frame_s16``, ``cfg_frame_sfd16``
     - in
     - 7, 1, 1
     - Code length ``L``, spreading factor, SFD length
   * - ``cfg_sfd_pattern``
     - in
     - 32
     - SFD pattern, value ``i`` in bits ``[2i+1:2i]``
   * - ``cfg_acq_leak_shift``
     - in
     - 3
     - Search leak shift
   * - ``cfg_sfd_timeout``, ``cfg_sfd_mismatch_max``
     - in
     - 12, 4
     - Fields of ``SFD_CFG``
   * - ``cfg_sfd_plus``, ``cfg_sfd_corr``, ``cfg_sfd_false``
     - in
     - 8 each
     - Fields of ``SFD_THRESH``
   * - ``acq_mf_i``, ``acq_mf_q``, ``acq_mag``, ``acq_mf_index``
     - in
     - 48, 48, 60, 32
     - Matched filter outputs and search magnitudes
   * - ``acq_mf_time``
     - in
     - 40
     - Time base of the sample ``acq_mf_index``
   * - ``acq_coh_start``, ``acq_coh_origin``
     - in
     - 1, 32
     - Coherent start event and the index ``o`` of tap 0 of pass 0
   * - ``acq_srch_restart``, ``acq_srch_origin``
     - in
     - 1, 32
     - Search restart event and the index of its first output
   * - ``acq_coh_strong``
     - in
     - 1
     - The detection was strong, valid with ``acq_coh_start``
   * - ``fe_tag_valid``, ``fe_tag_index``, ``fe_tag_ratio``
     - in
     - 1, 32, 16
     - Gain step tag
   * - ``fe_slip_valid``, ``fe_slip_late``, ``fe_slip_index``
     - in
     - 1, 1, 32
     - Drift slip
   * - ``fe_drift_valid``, ``fe_drift_frac``, ``fe_drift_index``
     - in
     - 1, 16, 32
     - Drift fraction of a pass start
   * - ``fpt_rd_req``, ``fpt_rd_tap``
     - in
     - 1, 10
     - First-path read request, ``fpt_rd_tap`` a multiple of 8
   * - ``pld_rd_req``, ``pld_rd_tap``
     - in
     - 1, 10
     - Payload read request, ``pld_rd_tap`` a multiple of 8
   * - ``seq_win_req``, ``seq_win_tap``
     - in
     - 1, 10
     - Window read request
   * - ``pac_srch_valid``, ``pac_srch_sum``, ``pac_srch_pos``, ``pac_srch_index``
     - out
     - 3, 84, 30, 32
     - Updated search sums, lane ``k`` in bits ``[28k+27:28k]`` and ``[10k+9:10k]``
   * - ``pac_sfd``, ``pac_sfd_index``, ``pac_sfd_time``
     - out
     - 1, 32, 40
     - SFD declared, index and time base of tap 0 of the last SFD pass
   * - ``pac_done``
     - out
     - 1
     - The CIR is final
   * - ``pac_error``, ``pac_error_code``
     - out
     - 1, 4
     - The attempt ends with an error
   * - ``pac_peak_tap``, ``pac_symbols``, ``pac_slip_pending``
     - out
     - 10, 16, 2
     - Peak tap, committed passes and pending slip of the committed CIR
   * - ``pac_saturated``, ``pac_slips``
     - out
     - 1, 8
     - Sticky saturation flag and net applied slips
   * - ``pac_corrected``, ``pac_reject``
     - out
     - 1 each
     - Counter events
   * - ``pac_drift_ref``, ``pac_drift_sum``
     - out
     - 16, 32
     - Drift fraction of the SFD pass and sum over the committed passes
   * - ``pac_freeze``, ``pac_freeze_index``
     - out
     - 1, 32
     - AGC freeze
   * - ``pac_trk_valid``, ``pac_trk_re``, ``pac_trk_im``, ``pac_trk_index``
     - out
     - 1, 32, 32, 32
     - Carrier tracking error vector
   * - ``pac_rd_valid``, ``pac_rd_data``, ``pac_rd_error``
     - out
     - 1, 448, 1
     - First-path read data, tap ``t + k`` in bits ``[56k+55:56k]``
   * - ``pac_pld_rd_valid``
     - out
     - 1
     - Payload read data is on ``pac_rd_data``
   * - ``pac_win_valid``, ``pac_win_data``, ``pac_win_error``
     - out
     - 1, 56, 1
     - Window read data

A tap word carries the in-phase part in bits [27:0] and the quadrature part in bits [55:28], both 28-bit signed.

``acq_mf_time`` is not listed in the unit interfaces of the design specification. The acquisition unit provides it beside the matched filter outputs.

Configuration
-------------

The unit samples the configuration ports in the cycle of ``seq_start`` and uses that copy until the next ``seq_start``.

.. list-table::
   :header-rows: 1

   * - Value
     - Definition
   * - ``S``
     - 16 when ``cfg_frame_s16`` is set, else 4
   * - ``P``
     - ``2*L*S``, the pass length in outputs (128 to 1,024)
   * - ``N_sfd``
     - 16 when ``cfg_frame_sfd16`` is set, else 8
   * - ``s[i]``
     - Pattern value ``i`` (0 to ``N_sfd - 1``): +1 for code 01, -1 for code 11, 0 for codes 00 and 10
   * - ``k``
     - ``cfg_acq_leak_shift``, with 0 taken as 1
   * - ``PLUS``, ``CORR``, ``FALSE``
     - The ``SFD_THRESH`` fields, in units of 1/256
   * - ``TIMEOUT``, ``MISMATCH_MAX``
     - The ``SFD_CFG`` fields

Configurations outside the frame format (``L`` below 16 or ``L*S`` above 512) are not supported. The unit then gives unspecified values, but it still ends every attempt on ``seq_stop``.

CIR RAM
-------

Tap ``t`` (0 to ``P - 1``) of set ``u`` (0 or 1) is stored in bank ``t mod 8`` at address ``u*128 + floor(t/8)``. The 56 data bits of a word are the tap word (or a search sum, below). They are encoded by ``trn_secded_enc`` into a 64-bit RAM word, and every read is decoded by ``trn_secded_dec`` (see the common cells specification).

The testbench can plant bit errors with the ``inject_flip(addr, mask)`` task of the RAM model of bank ``b``, at the hierarchy path ``<pac>.u_ram.g_bank[b].u_bank``, where ``<pac>`` is the instance of ``trn_pac``.

One set is the committed set. It is set 0 after reset, and it changes only when a coherent pass commits (below). The read ports always read the committed set, and search always runs in the other set, so the committed CIR of the last attempt stays readable while the next attempt searches. RAM contents are never reset, and no attempt reads a word that it has not written itself.

Search
------

Search runs from ``seq_start`` until ``acq_coh_start``. The first search output is ``O = seq_arm_index + P``, and the search origin ``O_s`` is ``O`` at the start of the attempt. Output ``n`` (with ``n >= O``) belongs to search pass ``floor((n - O_s) / P)`` at position ``p = (n - O_s) mod P``, and updates the sum of position ``p`` in set ``1 - c``, where ``c`` is the committed set.

.. code-block:: text

    pass 0:        E'(p) = mag(n)
    later passes:  E'(p) = min(E(p) - (E(p) >> k) + mag(n), 2^28 - 1)

``E(p)`` is the stored sum, 28 bits unsigned, kept in the in-phase field of the word with a zero quadrature field. The minimum sets the saturation flag. Every updated sum is returned on ``pac_srch_*``: the lane of output ``n`` has ``pac_srch_valid`` set, ``pac_srch_sum = E'(p)`` and ``pac_srch_pos = p``, and ``pac_srch_index`` is the index of lane 0. The lanes of one cycle hold consecutive outputs, and the returned stream has no gaps from ``O`` until the search ends. A sum is returned 10 cycles after its output was on ``acq_mag``.

The acquisition unit restarts the search at every detection candidate. An ``acq_srch_restart`` event in search sets ``O_s = acq_srch_origin`` for every output from ``acq_srch_origin`` on, so that output is the first of a new pass 0 and the outputs before it keep the passes of the old origin. ``acq_srch_origin - O`` is always a positive multiple of ``P``, so the positions do not move, and the returned stream goes on without a gap. An attempt can restart any number of times, but a restart must not come before the output at the origin of the previous restart has been presented. The event is ignored outside search and in the cycle of ``seq_start``. A restart whose origin has not been presented is dropped by ``seq_start`` and when the search ends, so it never reaches the next attempt or a coherent pass.

Search ends in the cycle of ``acq_coh_start``. Outputs that had not entered the pipeline by then are not searched. The acquisition unit no longer uses the sums at that time. ``acq_coh_start`` is ignored while ``seq_cir_hold`` is high, and the unit then stays in search, so a held CIR is never written. It is also ignored outside search and after the first one of an attempt.

Coherent accumulation
---------------------

Passes and taps
~~~~~~~~~~~~~~~

Pass 0 starts at output ``s_0 = o = acq_coh_origin``. Pass ``j`` covers outputs ``s_j`` to ``s_j + P - 1``, and tap ``t`` of pass ``j`` is output ``s_j + t``. The next pass starts at

.. code-block:: text

    s_{j+1} = s_j + P + a_{j+1}

where ``a_{j+1}`` is 1 when a late slip is taken at that boundary (see Drift slips) and 0 otherwise. An output skipped by a late slip belongs to no pass. The boundary of pass ``j`` is ``b_j = s_{j-1}``, the start of the previous pass, with ``b_0 = o - P``.

``N`` is the number of passes committed in this attempt. While ``N = 0`` a pass has no reference: it writes ``y(s_j + t)`` to every tap of the set that is not committed and reads nothing. Once ``N > 0`` a pass reads the committed set and writes the other set:

.. code-block:: text

    c_s(t)   = sat((c(t - d) * g + 2^13) >> 14)
    new(t)   = sat(c_s(t) + y(s_j + t))

Here ``c(x)`` is the committed tap ``x mod P``, ``d`` the pending slip (0 or -1), ``g`` the pending scale of the pass (unsigned, 14 fraction bits), ``>>`` a floor shift and ``sat`` the saturation to 28-bit signed, ``[-2^27, 2^27 - 1]``. The product and the sum are exact before the saturation. A pass saturates when either ``sat`` clips for any of its taps. When ``g = 2^14`` the first line gives ``c_s(t) = c(t - d)`` exactly.

Symbol metric and decision
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every pass with ``N > 0`` forms its metric over the five taps ``t = q - 2`` to ``q + 2``, where ``q`` is the peak tap of the committed CIR (below), from the values ``c_s(t)`` of its own tap update:

.. code-block:: text

    M_re = sum( y_re(s_j+t) * c_s_re(t) + y_im(s_j+t) * c_s_im(t) )
    M_im = sum( y_im(s_j+t) * c_s_re(t) - y_re(s_j+t) * c_s_im(t) )
    E_c  = sum( c_s_re(t)^2 + c_s_im(t)^2 )

The sums are exact (``M_re`` and ``M_im`` fit in 48 bits signed, ``E_c`` in 58 bits unsigned). The normalised metric ``r`` is a signed value in units of 1/256:

.. code-block:: text

    if E_c = 0:   r = 0
    else:         v = floor(256 * |M_re| * N / E_c)
                  r = min(v, 511)    when M_re >= 0
                  r = -min(v, 512)   when M_re < 0

A pass with ``N = 0`` has ``r = 256``. The decision is ``d = +1`` when ``r > PLUS``, ``d = -1`` when ``r < -PLUS``, and ``d = 0`` otherwise.

Commit and discard
~~~~~~~~~~~~~~~~~~

A pass is erased when a gain tag ``T`` (below) lies in ``b_j < T < s_j + P``. A pass commits when it is not erased, ``d = +1``, it is not a wait pass (see Level passes), and it is neither the pass after the SFD nor later. Every other pass is discarded, which leaves the committed set and all committed state as they were.

When pass ``j`` commits, in this order:

1. the set it wrote becomes the committed set,
2. ``N`` increases by one, saturating at 65,535 (``pac_symbols``),
3. the pending scale returns to ``2^14``,
4. a pending slip ``d = -1`` is applied: ``pac_slips`` decreases by one and ``d`` returns to 0,
5. the peak tap is updated (see Peak tap),
6. if the pass saturated, the saturation flag is set,
7. its drift fraction is added to the drift sum (see Drift sums).

Gain tags and pending scale
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A gain tag is an ``fe_tag_valid`` event with index ``T = fe_tag_index`` and ratio ``R = fe_tag_ratio`` (unsigned, 14 fraction bits). Tags of an attempt are taken in index order. The pending scale ``g_j`` of pass ``j`` is

.. code-block:: text

    g_0 = 2^14
    g_{j+1} = 2^14            if pass j commits
    g_{j+1} = fold(g_j, F_j)  otherwise
    fold(g, R) = min((g * R + 2^13) >> 14, 2^18 - 1), applied ratio by ratio in list order

The fold list ``F_j`` of pass ``j`` holds the ratios of every tag with ``b_j < T <= s_j`` in index order, followed by the level ratio ``lambda_{j-1}`` when pass ``j - 1`` is a level pass. The pending scale thus holds the product of the ratios of every tag since the last commit that lies at least ``P`` outputs before the pass, and of the level ratios measured since then. A tag that lies closer erases the pass. Tags with ``T <= o - P`` are ignored.

Level passes
~~~~~~~~~~~~

A gain step follows a change of the channel level, and the tag ratio corrects only the gain. The passes after the step can still differ from the level of the committed CIR by the part of the change that the step did not cancel, and a level can also change with no gain step at all while the AGC window holds it. The metric ``r`` measures the level of a pass against the reference, so a pass 10 dB below the reference gives ``r`` near 81 and fails the commit test at any signal-to-noise ratio. The unit therefore measures the level on one pass, scales the reference to it, and reports that pass and the next one to the SFD detector in units of the new level.

These rules apply to the passes ``j <= J``. A pass is in band when it is not erased, is neither a level pass nor a wait pass, has ``N > 0`` at its start, and has ``PLUS/4 < |r| <= PLUS`` (``PLUS/4`` rounded down). A pass that meets the same conditions with ``|r| <= PLUS/4`` is faint. ``B_j`` counts the passes in band up to pass ``j``, and a faint pass neither adds to the count nor ends it:

.. code-block:: text

    B_j = B_{j-1} + 1    when pass j is in band
    B_j = B_{j-1}        when pass j is faint
    B_j = 0              otherwise, and before pass 0

The flag ``D`` (level due) is cleared at coherent start. At the end of each pass ``j``, in this order:

- ``D`` is set when pass ``j`` is erased and ``N > 0`` at its start,
- ``D`` is set when ``B_{j-1} >= 3``,
- ``D`` is cleared when pass ``j`` commits or is a level pass.

A pass that starts with ``D`` set and is not erased is a level candidate. A level candidate with ``d != +1`` and ``|r| > PLUS/4`` is a level pass. A candidate with ``d = +1`` is an ordinary pass and commits, because its level matches the reference. A candidate with ``|r| <= PLUS/4`` is an ordinary pass too (an empty SFD symbol, for example), and ``D`` stays set for the next pass. The pass after a level pass is a wait pass.

A level pass measures the level ratio

.. code-block:: text

    m_v      = min(max(|r_v|, 16), 512)
    lambda_v = 64 * m_v                             (unsigned, 14 fraction bits)

which is folded into the pending scale after the tags of the wait pass (fold list ``F_{v+1}``), so the reference is read at the new level from pass ``v + 2`` on. The level pass does not commit, because ``d != +1``. It enters the SFD history, the mismatch count, the tracking rule and the freeze rule with ``r = +256, d = +1`` when ``r_v > 0`` and ``r = -256, d = -1`` otherwise, because its magnitude is the level and its sign the symbol.

The wait pass started before ``lambda_v`` was known, so its writes hold the reference at the old level and it never commits. Its metric is brought to the new level, and the result replaces ``r`` and ``d`` everywhere (SFD history, mismatch count, tracking, freeze, and the false-SFD test when the wait pass is pass ``J + 1``):

.. code-block:: text

    r' = min(floor(|r| * 256 / m_v), 511)     when r >= 0
    r' = -min(floor(|r| * 256 / m_v), 512)    when r < 0
    d' = +1 when r' > PLUS, -1 when r' < -PLUS, 0 otherwise

The test passes ``J + 1`` and ``J + 2`` are never level candidates. Pass ``J + 1`` is a wait pass when pass ``J`` is a level pass.

The second rule of ``D`` looks at ``B_{j-1}`` because the metric of a pass is known only after the next pass has started. It needs three passes in band so that noise at a low signal level does not start a level pass, which would scale the reference down and raise the noise of every later metric. Empty SFD symbols are faint at a fair signal level, so they do not count. They do not end the count either, because a drop just before an SFD that begins with empty symbols must still be measured on its first nonzero symbols.

A gain step costs the two erased passes, and a level change makes the level pass and the wait pass count at the new level. A level drop with no gain step needs about seven passes that are not faint before it is measured (the pass in which it happens, three passes in band, the pass in which ``D`` is set, the level pass and the wait pass), and the passes in band enter the SFD history at the old level. For example, a 10 dB drop at the start of the second-last preamble symbol, followed by the SFD pattern 0, 0, +1, -1, +1, -1, -1, +1 with the reset thresholds, gives ``|r|`` near 81 on the two preamble passes and the first two nonzero SFD symbols, the empty symbols are faint, the fifth SFD symbol is the level pass, and the SFD is declared at its last symbol with ``C_J`` near 1,186 against ``CORR * Z = 864`` and two mismatches. A drop later than that, or before an SFD with fewer empty symbols, can still lose the SFD. A level below ``PLUS/1024`` of the reference is not measured.

Drift slips
~~~~~~~~~~~

A slip is an ``fe_slip_valid`` event with index ``X = fe_slip_index``, late when ``fe_slip_late`` is high, early otherwise. Slips with ``X < o`` are ignored. The others wait, in index order, for a pass boundary: at the start of pass ``j+1`` (``j >= 0``) the slip with the lowest index that satisfies ``X < s_j + P`` is taken, at most one per boundary. The others wait for later boundaries.

- A late slip sets ``a_{j+1} = 1``, so pass ``j+1`` and every later pass start one output later, and ``pac_slips`` increases by one. The committed CIR stays aligned with the signal, so a late slip is never pending.
- An early slip sets the pending slip ``d = -1`` from pass ``j+1`` on. Each pass then reads the committed tap ``t + 1`` for its tap ``t``, until a pass commits and applies it. An early slip taken while ``d = -1`` is dropped.

At a boundary the commit of the ending pass acts before the slip is taken. ``pac_slip_pending`` gives ``d`` as a 2-bit signed value. Slips are ignored in search, and no slip is taken after the start of the pass after the SFD.

An early slip taken at the start of the first test pass ``J + 1`` holds for both test passes and is dropped at the end of pass ``J + 2``: ``d`` returns to its value before that slip for the rescale pass, and ``pac_slips`` does not count it. From ``pac_sfd`` to the end of pass ``J + 2``, ``pac_slip_pending`` gives ``d`` of pass ``J`` after its commit, so that slip is never in it. Such a slip lies inside the SFD pass (``s_J <= X < s_J + P``), so the drift fraction ``f_J`` at the start of pass ``J`` does not include it, and applying it would move the final CIR one tap against ``pac_drift_ref``. A late slip taken there only moves the start of the test passes.

Peak tap
~~~~~~~~

The peak of a committed pass is the smallest tap ``t`` in ``P/4 - 16 <= t <= P/4 + 16`` with the largest ``|new_re(t)| + |new_im(t)|``. The window stays on the path that the acquisition unit detected, because the largest of all ``P`` taps of a CIR of four symbols at a low signal level is often a noise tap, and a metric on noise discards every later pass. Slips keep the path within a tap or two of ``P/4``. The window also keeps the metric taps at least 62 taps before the pass end, because the decision must be known before the next pass starts.

While ``N < 4`` the peak tap is ``P/4``. From the commit that brings ``N`` to 4 on, the peak tap is the peak of the committed pass as defined above. ``P/4 = L*S/2`` is exact, and it is where the acquisition unit places the detected peak (``acq_coh_origin``), so the metric stays on the acquisition peak until the reference holds four symbols. A few symbols alone are too noisy to locate the peak at a low signal level. The rescale pass leaves ``N`` unchanged, so it moves the peak tap only when ``N >= 4``.

``pac_peak_tap`` gives the peak tap, which the symbol metric uses. It is zero after reset, and ``P/4`` from the cycle after ``seq_start`` until ``N`` reaches 4.

Tracking and AGC freeze
~~~~~~~~~~~~~~~~~~~~~~~

A pass with ``N > 0`` that is not erased, has ``d != 0`` and is not a test pass (see After the SFD) sends a tracking event ``pac_trk_valid`` with ``pac_trk_index = s_j + P + TRN_EVENT_LEAD``. The error vector is ``(d*M_re, d*M_im)`` normalised to 31 bits:

.. code-block:: text

    m  = |d*M_re| OR |d*M_im|          (bitwise)
    b  = number of bits of m (0 when m = 0)
    sh = max(b - 30, 0)
    pac_trk_re = (d*M_re) >> sh,  pac_trk_im = (d*M_im) >> sh    (floor, sign-extended)

``pac_freeze`` is sent once per attempt, for the first of these passes: a pass with ``N > 0`` that is erased or has ``d != +1``, or the SFD pass ``J``. ``pac_freeze_index = s_j + P + TRN_EVENT_LEAD`` of that pass. An erased pass freezes the AGC because a gain step that erases every later pass would otherwise keep the freeze from ever being sent.

Drift sums
~~~~~~~~~~

The front end sends one drift event per coherent pass, with ``fe_drift_index = s_j`` and ``fe_drift_frac`` the fraction of a sample that its drift accumulator holds just before sample ``s_j`` (signed, 14 fraction bits). The unit holds the last event it received. The drift fraction ``f_j`` of pass ``j`` is the ``fe_drift_frac`` of the held event at the start of pass ``j`` when its ``fe_drift_index`` equals ``s_j``, and 0 otherwise.

.. code-block:: text

    pac_drift_ref = f_J                                     (the SFD pass, committed or not)
    pac_drift_sum = sum of f_j over the committed passes

``pac_drift_sum`` is a signed 32-bit value modulo ``2^32``. Slips need no term. An early slip applied at a commit moves the older passes one tap earlier in the committed CIR, and the drift accumulator of the front end moves by one sample at the same slip, so every committed pass is already in the frame of its own fraction. Both outputs are cleared by ``seq_start``, and both hold their final values from ``pac_done`` until the next ``seq_start``. The first-path unit forms the drift correction from them and ``pac_symbols``.

SFD detection
-------------

Every coherent pass up to the SFD, erased or not, enters a history of its result ``(r_j, d_j)``, or an erasure when it is erased. Level and wait passes enter with the values of Level passes. The correlation and the mismatch count of pass ``j`` are

.. code-block:: text

    C_j  = sum over i = 0 .. N_sfd-1 of s[i] * r_{j - N_sfd + 1 + i}      (erasures count as 0)
    MM_j = count of i with s[i] != d_{j - N_sfd + 1 + i}                  (erasures not counted)
    Z    = count of i with s[i] != 0

The SFD is declared at pass ``J``, the first pass with ``J >= N_sfd - 1``, ``C_J >= CORR * Z`` and ``MM_J <= MISMATCH_MAX``. A pass with ``j >= N_sfd - 1`` and ``C_j >= CORR * Z`` but ``MM_j > MISMATCH_MAX`` is a rejected candidate, and gives one ``pac_reject`` pulse.

The reset ``CORR`` is 0.5625. At the operating point of ``make measure-timing``, with the pattern 0, +1, 0, -1, +1, 0, 0, -1 (``Z`` = 4), the SFD pass correlated to 957 on average with a spread of 123 over the 197 good frames of one run, and two frames missed 640 with 585 and 595. A Gaussian correlation falls below 576 on 0.10% of the frames, against 0.49% below 640 (``CORR`` = 0.625) and 0.01% below 512 (``CORR`` = 0.5). A preamble that continues correlates with this pattern to 0 with the same spread and reaches 576 on 1.3e-6 of its passes. ``CORR`` is not lowered to 0.5 because of windows that hold erasures. With two gain steps at the start of the SFD 0, 0, +1, -1, +1, -1, -1, +1, the window that ends three passes early has its nonzero values -1, +1, -1 erased. Its other three nonzero values meet a preamble symbol, the level pass and the wait pass, which match them, and its two empty values meet preamble symbols, which make the two mismatches allowed. That window correlates to 769 in ``gain_step_two_close``, above 768 for ``CORR`` = 0.5 and below 864 for the reset ``CORR``.

``pac_sfd`` is sent for pass ``J`` with ``pac_sfd_index = s_J`` and ``pac_sfd_time`` the time base of sample ``s_J``, that is ``acq_mf_time + 64*lane`` of the cycle and lane in which output ``s_J`` was presented. Both hold until the next ``seq_start``.

When pass number ``TIMEOUT`` ends without a declaration, the attempt ends with ``TRN_ERR_SFD_TIMEOUT``. Passes count from 0 at coherent start, erased passes included, and pass ``TIMEOUT`` itself may still declare.

The attempt also ends with ``TRN_ERR_SFD_TIMEOUT`` when its passes show that a strong detection, one with ``acq_coh_strong`` high at coherent start, is not on a preamble. Now and then a strong detection on a signal that does not repeat (the STS or the payload of a frame) passes the preamble test of the acquisition unit. Its coherent passes then score ``r`` of random sign against the reference, while a preamble symbol scores the sign of the reference. The only passes of a preamble detection that may score ``d = -1`` are the SFD symbols that are not +1, because an empty symbol scores the noise, of either sign. This preamble check has two rules, and a weak detection is not checked:

- Negative rule. Let ``A`` be the largest ``N_sfd - 1 - i`` over the pattern values ``s[i]`` that are not +1, or 0 when every value is +1. At the end of pass ``j >= A`` that does not declare the SFD, the attempt ends when pass ``j - A`` is not erased and entered the SFD history with ``d = -1`` (a level or wait pass with the value that the history holds).
- Commit rule. A pass is counted when it is not erased and is neither a level pass nor a wait pass, from pass 0 on. At the end of the counted pass that brings the count to ``2 * N_sfd``, the attempt ends when that pass has not declared the SFD and ``N`` is below ``N_sfd``, counting a commit of that pass.

Pass ``k`` lies at position ``k - J + N_sfd - 1`` of the window of a declaration at pass ``J``, so it can lie on a pattern value that is not +1 only when ``J <= k + A``. When pass ``k + A`` ends without a declaration, no later declaration can place pass ``k`` on such a value, so the negative rule never ends a detection on a preamble for an SFD symbol of value -1 or 0. With the pattern 0, +1, 0, -1, +1, 0, 0, -1, ``A`` is 7, so a pass with ``d = -1`` ends the attempt when it leaves the correlation window. A preamble symbol scores ``d = -1`` on noise alone with a probability of about 0.6% for a reference of one symbol at 0 dB per symbol, and far less as the reference grows. On a signal that does not repeat about one pass in four or more scores ``d = -1``, and the rule ends the attempt ``A`` passes after the first of them. An erased pass never counts against a detection.

The commit rule ends a detection that commits now and then by chance and seldom scores ``d = -1``. A detection whose reference pass lies at most ``N_sfd`` counted passes before the SFD declares it by its ``2 * N_sfd``-th counted pass, and an earlier one has more than ``N_sfd`` counted preamble passes before that pass, each of which commits unless it is faint or below ``PLUS``. Erased, level and wait passes never commit, so they do not count, and gain steps that erase passes do not end a detection on a preamble. A weak detection is not checked, because at its level a preamble symbol against a reference of one symbol scores about 70 with a spread of about 80 and commits on fewer than half of its passes. Weak detections on the STS or on noise then run to ``TIMEOUT``.

After the SFD
-------------

The two passes ``J + 1`` and ``J + 2`` after the SFD are the test passes. Each runs as a coherent pass (reads, metric, writes to the set that is not committed) but never commits and sends no tracking event. At the end of pass ``J + 2`` the SFD is false when

.. code-block:: text

    K = number of test passes that are not erased
    K > 0  and  sum of r over those K passes > K * FALSE

and the attempt then ends with ``TRN_ERR_FALSE_SFD``. The result of pass ``J + 1`` alone never ends the attempt.

Otherwise, at the end of pass ``J + 2``, the final scale is

.. code-block:: text

    g_R = fold(g_{J+1}, F_{J+1} followed by every tag with s_{J+1} < T < s_{J+2} + P in index order)

If ``g_R != 2^14`` or ``d != 0``, one rescale pass runs. It reads the committed set, writes the other set with

.. code-block:: text

    new(t) = sat((c(t - d) * g_R + 2^13) >> 14)      for t = 0 .. P-1

and commits (steps 1 and 3 to 6 of Commit, ``N`` unchanged). ``pac_done`` follows, with ``pac_slip_pending`` then always zero. Tags with ``T >= s_{J+2} + P`` are not applied to the CIR.

False-SFD test
~~~~~~~~~~~~~~

A false SFD is declared early, with preamble symbols still to come, so its test passes score about the full symbol level (``r`` near 256). After a true SFD the test passes hold the gap and score noise. The sum of two passes keeps the mean distance between the two cases per pass and lowers the noise of the decision by ``sqrt(2)``. The erased test passes are left out of the sum, and the threshold is scaled to the passes that remain.

The figures below hold at the operating point of ``make measure-timing`` (``L`` = 127, ``S`` = 4, 20 dB CIR peak-to-noise over 18 symbols). There a preamble symbol scores 238 on average and the noise spread of ``r`` is 53 to 62. The pass after a true SFD averages 0.4 with a spread of 52.8 over the 197 good frames of one run. The rates follow from a Gaussian metric with ``FALSE`` at its reset value of 128.

.. list-table::
   :header-rows: 1

   * - Test
     - Good frames rejected
     - Continuing preambles accepted
   * - One pass, ``r > FALSE``
     - 0.78% (2.4 standard deviations)
     - 2.3% (2.0 standard deviations)
   * - Two passes, ``r_{J+1} + r_{J+2} > 2 * FALSE``
     - 0.04% (3.3 standard deviations)
     - 0.23% (2.8 standard deviations)

The 512-chip gap covers ``1024 / P`` passes. When ``P`` is at most ``512 + S``, both test passes lie in the gap. For a longer pass, the metric taps of pass ``J + 2`` also see the first STS pulses through the matched filter. Their polarities are random, so they add a term of zero mean to ``r_{J+2}``, with a spread of ``256 * sqrt(n) / Z_c`` for ``n`` nonzero code chips that meet a pulse out of the ``Z_c`` nonzero chips of the code. That term is 16 at the operating point above (``n`` = 63), which brings the spread of the two-pass sum from 74.7 to 76.4. It never exceeds ``256 / sqrt(Z_c)``, which is 64 for a code of 16 nonzero chips. The test on pass ``J + 1`` alone would gain nothing in those configurations, because the gap then holds a single pass.

The second test pass delays ``pac_done`` and the false-SFD outcome by one pass (at most 1,024 samples). The STS window is placed by ``pac_sfd`` and does not wait for either, and the shortest STS lasts 16,384 samples.

Errors
------

.. list-table::
   :header-rows: 1

   * - Code
     - Condition
   * - ``TRN_ERR_RAM``
     - A read of the pipeline (search passes other than pass 0 of an origin, coherent passes with ``N > 0``, the test passes, the rescale pass) or a first-path read between ``seq_start`` and ``seq_stop`` returns an uncorrectable word
   * - ``TRN_ERR_SFD_TIMEOUT``
     - No SFD by the end of pass ``TIMEOUT``, or the end of an attempt by the preamble check (see SFD detection)
   * - ``TRN_ERR_FALSE_SFD``
     - The test passes fail the false-SFD test

``pac_error`` is sent at most once per attempt. When several conditions are found in one cycle, the code is the first in the table. After ``pac_error`` the unit stops its pipeline, sends no further event in the attempt, and keeps serving the read ports.

A pass that reads an uncorrectable word does not commit and gives no result: no tracking, freeze or SFD event, no ``pac_reject``, and no timeout or false-SFD outcome. Its ``pac_error`` is the outcome of the attempt. A RAM error found by a read of a later pass, or by a first-path read, is sent after every result of the passes that end before the read. The writes of a pass that has committed are completed after ``pac_error``, so the committed set stays whole.

A read that returns a corrected single-bit error, by any port, gives ``pac_corrected`` in its result cycle, once per cycle even when several words were corrected in that cycle.

Tap 0 of the pass after a commit with ``d = -1`` is not read from the RAM. Its committed word is taken from the pipeline, which wrote it, because the RAM read would meet the read of tap ``P - 1`` of the ending pass in the same bank. An error planted in that word is therefore neither corrected nor reported by that pass.

Read ports
----------

Both ports read the committed set. A request is taken when it is high and no request of the same port is outstanding, and its valid pulse comes exactly 3 cycles after the cycle in which it was taken. The requester holds the request until the valid pulse, and a request that is high in the cycle after the pulse is a new request.

- A first-path request is taken only in a cycle in which the pipeline uses no bank, which is every cycle from ``pac_done`` until the next ``seq_start``. ``pac_rd_data`` holds the corrected taps ``fpt_rd_tap + k``, and ``pac_rd_error`` is set when any of the eight words is uncorrectable.
- A payload request (``pld_rd_req`` with ``pld_rd_tap``, a multiple of 8) is taken under the rule of a first-path request, in a cycle in which no first-path request is taken. Its data comes on ``pac_rd_data`` with ``pac_pld_rd_valid``. Its uncorrectable-word flag is not reported, because the payload unit reads only after the first-path unit has read every tap of the set.
- A window request is taken in a cycle in which its bank is not used by the pipeline and no first-path or payload request is taken. A bank becomes free at least once in any four cycles, so the valid pulse comes at most 6 cycles after the request is raised. ``pac_win_error`` is set when the word is uncorrectable.

After a commit the ports keep reading the previous committed set until the last word of the new one is written. They read the new set from the 15th cycle after the last output of the pass was on ``acq_mf_i``. A read therefore never returns a partly written set.

After reset, before any attempt has committed a pass, the committed set holds whatever the RAM powered up with, and the read ports return it with its error flags.

Timing
------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - Output on ``acq_mag`` to its sum on ``pac_srch_*``
     - 10
   * - Output ``s_j + P`` on ``acq_mf_i`` to the tracking, freeze, SFD, timeout and false-SFD results of pass ``j``
     - at most 20, at most 31 for a wait pass
   * - ``seq_stop`` to idle
     - 1

With the front-end and matched filter latencies (18 cycles from the pins to ``acq_mf_i``), an event with index ``s_j + P + TRN_EVENT_LEAD`` reaches the front end at least 90 cycles before its sample is on the pins.

The unit needs every tag and slip event at least 4 cycles before the output with its index is presented on ``acq_mf_*``, every drift event at least 1 cycle before, ``acq_coh_start`` at least 32 cycles before the output ``o``, and ``acq_srch_restart`` at least 32 cycles before the output ``acq_srch_origin``. The front end gives 18 cycles for tags and 6 for slips and drift events. A drift event for ``s_{j+1}`` must not come before pass ``j`` has started.

The level ratio of a level pass is folded into the pending scale at most 24 cycles after the last output of the level pass was on ``acq_mf_i``, after the tags of the wait pass. A pass lasts at least 42 cycles, so the ratio is always in the pending scale before the wait pass ends, and the wait pass is known as such before its own commit decision.

``seq_stop`` stops the pipeline in the next cycle, and no further event is sent until the next ``seq_start``. A pass whose last output was on ``acq_mf_i`` at most 7 cycles before ``seq_stop`` does not commit, because some of its reads are not yet decoded. Its writes and those of every later pass are dropped. The writes of a pass that has committed are completed, so the committed set stays whole. A ``seq_start`` during an attempt acts on the passes in flight in the same way. ``seq_start`` starts a new attempt from search. It clears ``N``, the pending scale, the pending slip, ``pac_slips``, ``pac_saturated``, the SFD history and the tag and slip queues, and it sets the peak tap to ``P/4`` of the new configuration.

Limits
------

The unit holds at most four tags and two slips that are not yet applied. The AGC hold-off of one symbol keeps tags far enough apart, and a real carrier offset gives slips thousands of samples apart. When a tag arrives with four waiting, the oldest is dropped. When a slip arrives with two waiting, it is dropped. Both are outside the specification.

When the last symbol of the SFD has ``s[N_sfd - 1] = +1`` and the pass decides +1, it commits like a preamble pass, because the SFD is declared only after its commit decision.
