Acquisition unit
================

The acquisition unit ``trn_acq`` runs the ternary matched filter over the derotated samples of the front end, finds the preamble in the leaky search sums that the accumulator keeps, and estimates the carrier offset at the detected peak. It then loads the NCO of the front end and tells the accumulator where coherent accumulation starts.

The matched filter is a shift register of derotated samples followed by six carry-save adder trees, one per lane and rail. Each tree is split into four quarter trees, so the four quarter-symbol partial sums of every output come out of the same hardware that forms the output itself. A three-tap pulse filter combines the adjacent outputs of one pulse before the search magnitude is taken. The magnitudes go to the accumulator, which returns the updated leaky sums. The detector compares the largest sum of every pass with a threshold set from the noise floor of the previous pass and from the distribution that noise alone gives the sums at that pass, for a fixed false-alarm probability per position. The carrier estimate combines quarter products and symbol products over a few symbols after the peak and turns them into angles with one iterative vectoring CORDIC. The search starts again with fresh sums at every detection candidate and keeps running while the candidate is tested, so a candidate that is dropped costs no search time and leaves no energy in the sums. A strong candidate must show that it repeats from symbol to symbol in the same products, or it is dropped, so that the STS or the payload of a frame cannot hold the attempt. A weak candidate is taken as it is, because at that level no test over a few symbols can tell a preamble from a signal that does not repeat.

Every rule below is written per sample index (see :doc:`design`, Sample index). Cycle counts are given only for latencies and margins.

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
   * - ``cfg_code``, ``cfg_frame_l``, ``cfg_frame_s16``
     - in
     - 254, 7, 1
     - Preamble code, code length ``L`` and spreading factor
   * - ``cfg_nco_freq``
     - in
     - 24
     - Search frequency word ``NCO_FREQ``
   * - ``cfg_acq_mag_shift``, ``cfg_acq_leak_shift``, ``cfg_acq_confirm``, ``cfg_acq_cfo_symbols``
     - in
     - 4, 3, 3, 4
     - Fields of ``ACQ_CFG``
   * - ``cfg_acq_thr``, ``cfg_recip_p``
     - in
     - 12, 18
     - ``ACQ_THRESH.THR`` and ``RECIP_P.RECIP``
   * - ``fe_i``, ``fe_q``, ``fe_index``
     - in
     - 24, 24, 32
     - Derotated samples of the front end
   * - ``fe_time``, ``fe_sync``
     - in
     - 40, 1
     - Time base beside the front end samples
   * - ``fe_tag_valid``, ``fe_tag_index``, ``fe_tag_ratio``
     - in
     - 1, 32, 16
     - Gain step tag of the front end
   * - ``pac_srch_valid``, ``pac_srch_sum``, ``pac_srch_pos``, ``pac_srch_index``
     - in
     - 3, 84, 30, 32
     - Updated search sums returned by the accumulator
   * - ``acq_mf_i``, ``acq_mf_q``
     - out
     - 48 each
     - Matched filter outputs, lane ``k`` in bits ``[16k+15:16k]``, signed
   * - ``acq_mag``
     - out
     - 60
     - Search magnitudes, lane ``k`` in bits ``[20k+19:20k]``, unsigned
   * - ``acq_mf_index``
     - out
     - 32
     - Index of lane 0 of the matched filter outputs
   * - ``acq_mf_time``, ``acq_mf_sync``
     - out
     - 40, 1
     - ``fe_time`` and ``fe_sync`` of the sample ``acq_mf_index``
   * - ``acq_detect``, ``acq_peak_index``
     - out
     - 1, 32
     - Detection event and the peak index ``n_pk``
   * - ``acq_cfo_done``, ``acq_cfo_freq``
     - out
     - 1, 24
     - Carrier estimate ready, and the frequency word loaded
   * - ``acq_nco_load``, ``acq_nco_freq``, ``acq_nco_index``
     - out
     - 1, 24, 32
     - NCO load event for the front end
   * - ``acq_coh_start``, ``acq_coh_origin``
     - out
     - 1, 32
     - Coherent start event for the accumulator
   * - ``acq_srch_restart``, ``acq_srch_origin``
     - out
     - 1, 32
     - Search restart event for the accumulator and the index of its first output
   * - ``acq_testing``
     - out
     - 1
     - A candidate is under test
   * - ``acq_coh_strong``
     - out
     - 1
     - The detection was strong, valid with ``acq_coh_start``

``fe_time``, ``fe_sync``, ``acq_mf_time`` and ``acq_mf_sync`` are not listed in :doc:`design`. They carry the time base beside the matched filter outputs, so that the accumulator can time-stamp a pass without its own copy of the front end latency.

The events ``acq_detect``, ``acq_cfo_done``, ``acq_nco_load``, ``acq_coh_start`` and ``acq_srch_restart`` are one-cycle pulses. ``acq_testing`` is a level (see Candidates). Their data ports are valid in the cycle of the pulse and hold their values until the next event of the same kind or the next ``seq_start``. The exceptions are ``acq_cfo_freq``, ``acq_nco_freq`` and ``acq_nco_index``, which are also written while a candidate is tested, so they are valid in the cycle of their event and not before it. The sequencer and the front end read them only in that cycle.

Configuration
-------------

The unit reads the configuration ports from the cycle after ``seq_start`` on, and they are stable until ``seq_stop``. The following values are derived from them.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Value
     - Meaning
   * - ``L``
     - ``cfg_frame_l``
     - Code length, 16 to 127
   * - ``S``
     - 16 when ``cfg_frame_s16`` is set, else 4
     - Spreading factor
   * - ``P``
     - ``2*L*S``
     - Symbol length in samples, at most 1,024
   * - ``c[j]``
     - ``cfg_code[2j+1:2j]``
     - Code chip ``j`` (01 is +1, 11 is -1, 00 and 10 are 0)
   * - ``k``
     - ``cfg_acq_leak_shift``, with 0 taken as 1
     - Leak shift of the search sums, 1 to 7
   * - ``N``
     - ``cfg_acq_cfo_symbols``, with 0 taken as 1
     - Symbols in the carrier estimate, 1 to 15
   * - ``CONFIRM``
     - ``cfg_acq_confirm``
     - Detection needs ``CONFIRM + 1`` passes
   * - ``THR``
     - ``cfg_acq_thr``
     - Threshold scale, unsigned with 8 fraction bits
   * - ``RECIP``
     - ``cfg_recip_p``
     - ``round(2^24 / P)``, as programmed
   * - ``MAG_SHIFT``
     - ``cfg_acq_mag_shift``
     - Magnitude shift, 0 to 15

A leak shift of 0 is taken as 1 because the accumulator does the same, and ``E - (E >> 0)`` would forget everything. Configurations outside the frame format (``L`` below 16, or ``L*S`` above 512) are not supported, and the unit then gives unspecified values.

Attempt and idle
----------------

The unit is active from the cycle after ``seq_start`` until ``seq_stop``, and idle after reset and from the cycle after ``seq_stop``. A ``seq_start`` during an attempt starts a new attempt. ``seq_stop`` ends the attempt at once: every pending event is dropped and no event is sent from the cycle after ``seq_stop``.

While the unit is idle, the clock of the delay line is gated off, so the line holds its last samples. The rest of the pipeline keeps running. ``acq_mf_index``, ``acq_mf_time`` and ``acq_mf_sync`` follow the front end with the matched filter latency at all times, and ``acq_mf_i``, ``acq_mf_q`` and ``acq_mag`` are zero.

Within an attempt the outputs open at the matched filter output with index ``O = seq_arm_index + P``. Every output before it in the stream is zero, and that output and every later one of the attempt carries the values defined below. The first search pass of the accumulator starts at ``O``, and its outputs use only samples of the attempt (``O - 2*S*(L-1) = seq_arm_index + 2*S``). The unit requires that sample ``seq_arm_index`` appears on ``fe_index`` no earlier than the cycle of ``seq_start``, which the arm latency of the sequencer guarantees.

Matched filter
--------------

Filter
~~~~~~

Let ``x[n]`` be the complex derotated sample with index ``n`` (lane ``k`` of ``fe_i`` and ``fe_q`` in the cycle whose ``fe_index`` is ``n - k``). The matched filter output with index ``n`` is

.. code-block:: text

    y[n] = sum over j = 0 .. L-1 of  c[j] * x[n - 2*S*(L-1-j)]

computed exactly, separately for the in-phase and quadrature rails. Because ``|x|`` is at most 128 per rail, ``|y|`` is at most 16,256, and the 16-bit signed result never overflows. ``n`` is the index of the newest sample in the sum, so the last code chip of the symbol (``j = L-1``) is the newest sample.

Quarter sums
~~~~~~~~~~~~

The code chips are split into four quarters. With ``b[m] = ceil(m*L/4)`` for ``m`` = 0 to 4, chip ``j`` belongs to quarter ``q(j) = (j >= b[1]) + (j >= b[2]) + (j >= b[3])``. The quarter sum ``m`` of output ``n`` is

.. code-block:: text

    Q[m][n] = sum over j with q(j) = m of  c[j] * x[n - 2*S*(L-1-j)]

A quarter has at most 32 chips, so ``|Q|`` is at most 4,096 per rail. The filter output is the sum of the four quarters, ``y[n] = Q[0][n] + Q[1][n] + Q[2][n] + Q[3][n]``. The quarter sums are internal and are used only by the carrier estimate.

Pulse filter and magnitude
~~~~~~~~~~~~~~~~~~~~~~~~~~

A pulse covers about three samples at two samples per chip, so the search combines three adjacent outputs coherently before it takes the magnitude. Let ``u[m]`` be the output with index ``m`` as it appears on ``acq_mf_i`` and ``acq_mf_q``, that is ``y[m]`` within the attempt from ``O`` on and zero before ``O`` and while the unit is idle. The pulse filter output for the magnitude with index ``n`` is

.. code-block:: text

    z[n] = u[n-5] + 2*u[n-4] + u[n-3]

per rail, exact in 18 bits signed (``|z|`` is at most 65,024). The search magnitude is

.. code-block:: text

    mag[n] = min((zI[n]^2 + zQ[n]^2) >> MAG_SHIFT, 2^20 - 1)

with a floor shift. It goes to the accumulator on ``acq_mag``, in the same cycle and lane as ``y[n]`` on ``acq_mf_i`` and ``acq_mf_q``. The magnitude with index ``n`` is therefore centred on output ``n-4``, and the detector subtracts 4 from the index of a crossing. The filter reads outputs that left the unit one or two cycles earlier, which keeps the magnitude at the latency of the filter output. Because ``u`` is zero before ``O``, the magnitudes ``O`` to ``O+2`` are zero and ``O+3`` and ``O+4`` use only part of the filter.

The taps (1, 2, 1) approximate the sampled raised-cosine pulse of the frame format. Against a filter matched to the whole pulse, the loss is 0.37 dB averaged over the sample phase of the pulse and at most 0.89 dB, where the code-only magnitude ``|y|^2`` loses 2.77 dB on average and 3.47 dB at worst. The verification document derives these figures in its detector calculation.

Structure
~~~~~~~~~

The structure does not change any value above. It is given because it sets the size and the latency.

The three samples of a cycle are registered and then shifted into a line of 1,008 samples of 8-bit I and Q, which reaches the oldest sample of any tap (delay 1,008 for ``S = 4`` and 992 for ``S = 16``). Tap ``t = L-1-j`` of the filter sits at delay ``2*S*t``, so tap ``t`` holds chip ``c[L-1-t]``. Taps 0 to 31 select delay ``8t`` or ``32t`` with ``S``, and the taps from 32 on exist only for ``S = 4``. At the start of an attempt the code is reversed and shifted into tap order, and each tap is assigned to its quarter. Tap ``t`` is in quarter 3 when ``t <= floor(L/4) - 1``, in quarter 2 when ``t <= floor(L/2) - 1``, in quarter 1 when ``t <= floor(3L/4) - 1``, and otherwise in quarter 0. Over all allowed ``L`` the quarters 0 to 3 use at most taps 12 to 126, 8 to 94, 4 to 62 and 0 to 30, and each quarter tree has exactly those inputs.

Each input is the sample, its complement or zero, as selected by the ternary chip, with the sign bit inverted so that every operand is unsigned. A correction constant per quarter restores the two's complement sum and adds one for every -1 chip. Stage 1 sums blocks of eight taps in carry-save form and resolves each block to 11 bits. Stage 2 adds the blocks and the constant of each quarter to the 16-bit quarter sum. Stage 3 adds the four quarters. In the cycle in which the outputs of one cycle leave stage 3, the pulse filter forms ``z`` for the magnitudes of the following cycle from them and from the two newest outputs of the cycle before, each masked to zero when its output is not yet open. Stage 4 squares both rails of ``z`` and stage 5 forms the magnitude.

Detection
---------

Returned sums
~~~~~~~~~~~~~

The accumulator returns the updated leaky sum of every search position on ``pac_srch_*``. The unit treats the valid lanes, in lane order within a cycle and in cycle order, as one stream of elements ``e = 1, 2, 3, ...``. Element ``e`` has the sum ``E[e]`` (28 bits, unsigned), the position ``pos[e]`` (0 to ``P-1``) and the matched filter index ``idx[e] = pac_srch_index + lane``. The unit expects what the accumulator specifies: passes of ``P`` positions, the first starting at position 0 with matched filter index ``O``, and every lane valid from the first valid lane until the search ends. Pass 1 here is the search pass that the accumulator specification numbers 0, and its sums are the magnitudes themselves, because that pass writes without reading. A gap in the stream is not a mode of operation, and the checker flags it.

A pass ends at an element with position ``P-1``. Pass 1 consists of the elements up to the first such element, and pass ``n`` of the elements after the end of pass ``n-1`` up to the next end.

After ``n`` passes of noise alone, the sum of a position is ``sum over i = 0 .. n-1 of a^i * mag`` with ``a = 1 - 2^-k``, a weighted sum of ``n`` independent exponential magnitudes. Its mean grows with ``n`` and its spread shrinks relative to the mean, so the detector compares each pass with its own threshold, taken from the noise floor of the pass before and from the known distribution of the sums at that pass.

Pass statistics
~~~~~~~~~~~~~~~

Per pass ``n`` the unit keeps

- ``Emax[n]``, the largest ``E[e]`` over the elements of pass ``n``, and ``e*[n]``, the first element of the pass that has it,
- ``S[n]``, the sum over the elements of pass ``n`` of ``min(E[e], V[n])``, exact in 38 bits,
- the floor ``M[n] = max((S[n] * RECIP) >> 24, 64)``, 32 bits, with a floor shift.

The clip level is ``V[n] = 16 * M[n-2]``, 36 bits, for ``n >= 3``. Passes 1 and 2 are not clipped. The clip keeps a strong preamble out of the floor estimate, so the signal does not raise its own threshold. A clip at 16 times the floor of two passes earlier leaves the noise alone practically untouched, because the floor grows by less than a factor of 3 over two passes after arm and a noise-only sum exceeds 5 times its mean with a probability below ``10^-4`` from pass 3 on. The floor is limited to at least 64. When the mean noise magnitude falls to a few units, the magnitudes after ``MAG_SHIFT`` take only a few small integer values, and the sums no longer follow the distribution that the table assumes (with a mean magnitude of 0.7, noise alone crosses in most windows). With the limit, ``T[2]`` is at least 1,052, which any frame that can be received crosses easily. You should choose ``MAG_SHIFT`` so that the mean noise magnitude stays above 64, because below it the limit and not the noise sets the threshold. At the reset value of 10 the noise of ``make measure-acq`` gives a mean magnitude of about 410.

Threshold
~~~~~~~~~

Pass 1 has no threshold. For pass ``n >= 2`` the threshold is computed from the floor of the previous pass:

.. code-block:: text

    G[n] = THR * H(k, min(n, 63))             27 bits
    T[n] = (M[n-1] * G[n]) >> 18              41 bits

``THR`` has 8 fraction bits and ``H`` has 10, which the shift by 18 removes. ``H(k, n)`` is the level that a noise-only sum of pass ``n`` exceeds with the probability ``q`` at one position, divided by the mean of the same sum at pass ``n-1``, which is what ``M[n-1]`` estimates. The false-alarm probability per position is ``q = 10^-6`` in every pass. Passes from 63 on use the entry of pass 63. For ``k = 5`` its level is 7% above the steady-state level at ``q``, and noise alone crosses it with a probability of about ``5 * 10^-8`` per position and pass, so a long search errs towards fewer false alarms. ``THR`` scales every threshold, and its reset value of 1.0 gives the figures of ``q``.

``scripts/gen_acq_tables.py`` computes ``H`` with the Lugannani-Rice saddlepoint approximation of the tail of a weighted sum of exponentials, and rounds ``1024`` times the ratio half up. The table below is the one the unit uses, and a leak shift of 0 reads the column of ``k = 1``:

.. code-block:: text

    n    k = 1   k = 2   k = 3   k = 4   k = 5   k = 6   k = 7
    2    14882   15571   16171   16595   16839   16968   17033
    3    10118   9378    9384    9538    9655    9723    9760
    4    8751    7339    7080    7121    7190    7236    7261
    5    8202    6349    5913    5883    5923    5957    5977
    6    7955    5781    5209    5125    5144    5169    5186
    7    7837    5425    4740    4611    4613    4632    4646
    8    7779    5189    4406    4238    4226    4239    4251
    9    7750    5026    4157    3954    3930    3939    3949
    10   7736    4912    3967    3731    3695    3701    3709
    11   7729    4830    3817    3551    3505    3507    3514
    12   7726    4771    3697    3403    3347    3345    3351
    13   7724    4727    3600    3279    3213    3208    3213
    14   7723    4695    3520    3174    3099    3091    3095
    15   7723    4671    3454    3084    2999    2989    2992
    16   7722    4654    3398    3005    2912    2899    2901
    17   7722    4641    3351    2937    2835    2819    2820
    18   7722    4631    3312    2877    2767    2748    2749
    19   7722    4624    3278    2823    2705    2684    2684
    20   7722    4618    3249    2776    2650    2626    2625
    21   7722    4614    3224    2733    2600    2573    2572
    22   7722    4611    3203    2695    2554    2525    2523
    23   7722    4609    3185    2661    2512    2481    2478
    24   7722    4607    3169    2630    2474    2440    2436
    25   7722    4606    3156    2602    2439    2402    2398
    26   7722    4605    3144    2576    2406    2367    2362
    27   7722    4604    3134    2552    2376    2335    2329
    28   7722    4603    3125    2531    2348    2304    2297
    29   7722    4603    3117    2511    2321    2276    2268
    30   7722    4603    3110    2494    2297    2249    2241
    31   7722    4602    3104    2477    2274    2224    2215
    32   7722    4602    3099    2462    2253    2200    2191
    33   7722    4602    3095    2448    2233    2178    2168
    34   7722    4602    3091    2435    2214    2157    2146
    35   7722    4602    3088    2423    2196    2137    2125
    36   7722    4602    3085    2412    2179    2118    2106
    37   7722    4602    3082    2402    2163    2100    2087
    38   7722    4602    3080    2392    2149    2083    2069
    39   7722    4602    3078    2384    2134    2066    2052
    40   7722    4602    3076    2376    2121    2051    2036
    41   7722    4602    3075    2368    2108    2036    2020
    42   7722    4602    3073    2361    2096    2022    2005
    43   7722    4602    3072    2354    2085    2008    1991
    44   7722    4602    3071    2348    2074    1995    1977
    45   7722    4602    3070    2343    2063    1982    1964
    46   7722    4602    3070    2337    2054    1971    1952
    47   7722    4602    3069    2333    2044    1959    1939
    48   7722    4602    3068    2328    2035    1948    1928
    49   7722    4602    3068    2324    2027    1937    1916
    50   7722    4602    3067    2320    2018    1927    1906
    51   7722    4602    3067    2316    2011    1917    1895
    52   7722    4602    3067    2313    2003    1908    1885
    53   7722    4602    3066    2309    1996    1899    1875
    54   7722    4602    3066    2306    1989    1890    1866
    55   7722    4602    3066    2304    1983    1881    1856
    56   7722    4602    3066    2301    1976    1873    1847
    57   7722    4602    3065    2299    1970    1865    1839
    58   7722    4602    3065    2296    1965    1857    1830
    59   7722    4602    3065    2294    1959    1850    1822
    60   7722    4602    3065    2292    1954    1843    1815
    61   7722    4602    3065    2290    1949    1836    1807
    62   7722    4602    3065    2288    1944    1829    1799
    63   7722    4602    3065    2287    1939    1822    1792

With the reset settings (``k = 5``, ``THR`` = 1.0, ``CONFIRM`` = 1), a noise-only search of 30 tested passes of 1,016 positions detects with a probability of about 0.5%. The detector calculation in :doc:`verification` gives this figure, the detection that goes with it and the rate of a search left running.

Gain steps
~~~~~~~~~~

An up step of the RF gain during search raises the new magnitudes at once, while the floor and the table still describe the old level, so a step of a few dB makes noise cross within a few passes. The detector therefore restarts its pass statistics after every up step. The accumulator does not act on gain tags in search, and the sums keep their decayed old magnitudes.

A gain tag is an ``fe_tag_valid`` event with index ``g = fe_tag_index``. It is an up step when ``fe_tag_ratio`` is above 16,384 (1.0 with 14 fraction bits). Other tags are ignored, because a down step only makes the threshold more conservative. An up step reaches the magnitudes from index ``g + 3`` on, and every input of the magnitudes from ``R = g + 2*S*(L-1) + 5`` on. It is counted when ``R - O`` is positive as a signed 32-bit number. Earlier steps reach only outputs before ``O``, which are zero. Index comparisons below are signed 32-bit differences.

- A pass that holds an element with ``idx[e] >= g + 3`` and whose first element has ``idx[e] < R`` takes no decision. It does not cross, and ``C`` becomes 0.
- The first pass whose first element has ``idx[e] >= R`` is numbered 1 again, and the passes after it 2, 3 and so on. The Pass statistics and Threshold rules use these numbers, so that pass takes no decision either, the next one uses ``H(k, 2)``, and the clip starts again with the third pass.

A further up step extends the range to run from ``g + 3`` of the first step to ``R`` of the new one when ``g`` of the new step is at most ``idx[e] + 3*SETTLE + 81``, where ``e`` is the element that ends the last pass starting before ``R`` of the range and ``SETTLE`` is the field of ``AGC_TIMING``. Otherwise the new step starts a range of its own. The unit decides by the cycle of the tag, which must come before the cycle in which element ``e`` is returned. The offset follows from the tag lead of ``SETTLE`` cycles at the pins and the 28 cycles from a sample on the pins to its returned sum. After a restart the sums still hold old magnitudes of the lower level, so their mean grows more slowly than the table assumes and their spread is smaller than that of a sum of ``n`` equal terms. The threshold is then higher than needed, never lower. The front end sends a tag at least 18 cycles before the output ``g`` is on ``acq_mf_i``, which is earlier than any element it affects is returned. The unit takes tags from the cycle after ``seq_start`` until the detection and ignores the others.

Decision
~~~~~~~~

Pass ``n`` crosses when ``n >= 2`` and ``Emax[n] > T[n]``. Because ``T[n]`` is the same for every position of the pass, this is the same as testing every position as it is updated and keeping the largest crossing sum. The crossing position is ``p[n] = pos[e*[n]]``.

A confirmation count ``C`` is zero at the start of the attempt. At the end of pass ``n``:

- If pass ``n`` crosses, ``C`` is not zero and ``p[n]`` is near ``p[n-1]``, then ``C = C + 1``.
- Otherwise, if pass ``n`` crosses, ``C = 1``.
- Otherwise ``C = 0``.

Two positions ``a`` and ``b`` are near when ``a - b`` is -1, 0 or +1 modulo ``P``, that is when ``a - b`` is one of -1, 0, 1, ``P-1`` or ``-(P-1)``. ``C`` is not zero only when pass ``n-1`` crossed, so ``p[n-1]`` always exists when it is compared.

A candidate needs ``C >= CONFIRM + 1`` at the end of its pass, and Candidates below gives the other conditions. The reset value ``CONFIRM = 1`` asks for two passes in a row. It is needed at high SNR, because the pass that holds the partly filled first symbol of a preamble has aperiodic sidelobes that cross the threshold away from the true peak. The next pass holds the full peak, so the count restarts there and the detection is made one pass later at the right position. For a noise-free L = 31, S = 4 frame whose first full peak is in pass 13, pass 12 crosses at a sidelobe about 16 dB below the peak, and with ``CONFIRM = 0`` it would be detected at the wrong position. The confirmation also removes most of the noise crossings of the early passes, where the sums of one position are still nearly independent from pass to pass, which pays for the same ``q`` in every pass. The peak index is the centre of the pulse filter of the crossing element:

.. code-block:: text

    n_pk = idx[e*[n]] - 4        modulo 2^32

Candidates
~~~~~~~~~~

A candidate is found at the end of pass ``n`` when ``C >= CONFIRM + 1`` and

- no candidate is under test, or
- a candidate is under test and ``p[n]`` is far from its position, that is ``(p[n] - p_c) mod P`` is above ``TRN_ACQ_SPAN`` and below ``P - TRN_ACQ_SPAN``, where ``p_c`` is the position of the candidate under test and ``TRN_ACQ_SPAN`` is 16.

In the second case the new candidate replaces the one under test, which is dropped without a result. A crossing confirmed in the cycle of ``acq_detect`` or later gives no candidate and no restart, so a candidate that passes is never replaced. A crossing near the candidate under test is left alone, so a path of the same channel a few samples away does not restart the test. The span covers the delay spread of the multipath channels of ``make measure-timing``, whose strongest crossings move between paths up to 6 samples apart.

At every candidate the search restarts (see Search restart), and the carrier estimate and the preamble test below run on it while the search goes on. The candidate is under test from the cycle after it is found until the cycle in which it passes and ``acq_detect`` is sent, the cycle in which it fails (the cycle in which the load and start events would have been sent), or the cycle in which a new candidate replaces it. ``acq_testing`` is high in exactly those cycles, and it stays high from one candidate to the next when a candidate is replaced. Only a candidate that passes is a detection. The sequencer sees no candidate that fails or is replaced, apart from ``acq_testing``, which it reads for the acquisition timeout. Once a candidate passes, returned sums are ignored for the rest of the attempt.

A candidate is strong when ``Emax[n] >= 4 * M[n]``, where ``n`` is the pass in which it is found and ``M[n]`` the floor of that pass. Otherwise it is weak. Noise alone crosses at 2.2 to 16 times the floor depending on the pass, and a preamble at 0 dB per symbol crosses late in the search, near the threshold. A preamble well above the noise gives far more. The STS and the payload put their pulses on every eighth position with ``S = 4`` and every 16th with ``S = 16``, so at the largest sum they hold only a few times the mean, and with ``S = 4`` and a level a little above the noise their candidates can be weak. A weak candidate passes without a test, and the accumulator does not run its preamble check on it (``acq_coh_strong`` low).

Carrier estimate
----------------

Products
~~~~~~~~

The estimate uses the matched filter outputs with indices ``t[i] = n_pk + i*P`` for ``i = 2 .. N+1``. The outputs with ``i = 1`` are not used, because for short symbols they have already passed when the detection is made. At each ``t[i]`` the unit takes the four quarter sums ``Q[m][t[i]]`` and the pulse-filtered output centred on ``t[i]``, scaled back to the range of ``y``:

.. code-block:: text

    w[i] = (y[t[i]-1] + 2*y[t[i]] + y[t[i]+1]) >>> 2        per rail, floor

This is ``z[t[i]+4] >>> 2`` of the pulse filter, and ``|w|`` is at most 16,256. From them it forms the quarter sum and one symbol sum per lag ``D``:

.. code-block:: text

    Zq   = sum over i = 2 .. N+1, m = 0 .. 2 of  Q[m+1][t[i]] * conj(Q[m][t[i]])
    Z[D] = sum over i = 2+D .. N+1 of  w[i] * conj(w[i-D])

The lags are ``D`` = 1, 2, 4 and 8, and a lag is used when ``D <= N - 1``. ``D*`` is the largest lag used (1 for ``N`` = 2, 2 for ``N`` = 3 and 4, 4 for ``N`` = 5 to 8, 8 for ``N`` = 9 to 15). Every sum is exact. ``Zq`` has 32-bit signed components and each ``Z[D]`` 34-bit signed components, which hold the largest possible sums. The product of ``u`` with the conjugate of ``v`` is ``(uI*vI + uQ*vQ) + j*(uQ*vI - uI*vQ)``.

The symbol products take the pulse-filtered output because a single output of the code filter holds only part of the pulse energy. It loses 2.77 dB against a filter matched to the whole pulse on average over the sample phase, where the (1, 2, 1) filter loses 0.37 dB (see Pulse filter and magnitude). The quarter sums stay unfiltered. They enter the preamble test for ``N`` up to 4 and the frequency word only for ``N = 1``.

Angles
~~~~~~

An iterative vectoring CORDIC turns each sum into an angle in units of ``2^-16`` turn. For an input ``(X, Y)``:

1. If ``X < 0``, start with ``x = -X``, ``y = -Y`` and ``z = -2^15`` (half a turn). Otherwise start with ``x = X``, ``y = Y`` and ``z = 0``.
2. For ``i = 0 .. 14``: if ``y >= 0``, then ``x' = x + (y >> i)``, ``y' = y - (x >> i)`` and ``z' = z + a[i]``. Otherwise ``x' = x - (y >> i)``, ``y' = y + (x >> i)`` and ``z' = z - a[i]``. The shifts are arithmetic (floor), and ``x`` and ``y`` are 36-bit signed, which never overflows for these inputs.
3. The angle is ``z`` modulo ``2^16``, as a signed 16-bit value.

The constants are ``a[i] = round(2^16 * atan(2^-i) / (2*pi))``:

.. list-table::
   :header-rows: 1

   * - ``i``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
   * - ``a[i]``
     - 8192
     - 4836
     - 2555
     - 1297
     - 651
     - 326
     - 163
     - 81
     - 41
     - 20
     - 10
     - 5
     - 3
     - 1
     - 1

``theta_q`` is the angle of ``Zq`` and ``theta[D]`` the angle of ``Z[D]``. The unit runs them one after the other on the same CORDIC: ``theta_q`` alone when ``N = 1``, otherwise ``theta[1]``, ``theta[2]``, ``theta[4]`` and ``theta[8]`` as far as ``D*``. When ``N`` is 2 to 4, ``Zq`` follows the last lag, and only its ``x`` is used (see Preamble test).

Frequency word
~~~~~~~~~~~~~~

Adjacent quarters are ``P/4`` samples apart, so ``theta_q`` is the phase advance over a quarter symbol, and ``theta[D]`` is the advance over ``D`` symbols modulo one turn. With ``N = 1`` the quarter estimate is the estimate:

.. code-block:: text

    f = (4 * theta_q * RECIP) >> 16

With ``N >= 2`` the lag-1 angle is taken as it is, and each longer lag is unwrapped with the estimate of the lag before it:

.. code-block:: text

    u[1] = theta[1]                                    16-bit signed
    for D = 2, 4, 8 while D <= D*:
        e    = 2 * u[D/2] - theta[D]                   20-bit signed
        m    = (e + 2^15) >> 16                        round half up
        u[D] = theta[D] + m * 2^16                     20-bit signed
    f = (u[D*] * RECIP) >> (16 + log2(D*))            21-bit signed

All shifts are floor shifts of signed values. ``f`` is the residual frequency in the units of the frequency word (turns per sample times ``2^24``), measured against the search frequency. The word loaded into the NCO adds the search frequency back:

.. code-block:: text

    acq_nco_freq = acq_cfo_freq = (NCO_FREQ + f) modulo 2^24

The lag-1 angle covers plus or minus half a turn per symbol, which is at least plus or minus 487 kHz for every allowed ``P`` and so covers the capture range of plus or minus 320 kHz without help. The quarter estimate is therefore not used to unwrap it, because its noise is far larger. The longer lags reduce the error, because the phase noise of one product stays the same while the advance it measures grows with ``D``.

The unwrap chain is only as good as the phase noise of each lag sum. Step ``D`` picks the wrong turn when ``2*e[D/2] - e[D]`` exceeds half a turn, where ``e[D]`` is the angle error of ``Z[D]``, and a lag-1 angle near half a turn wraps when its error carries it over. At 36 to 40 ppm the lag-1 advance of ``P = 1016`` is 0.29 to 0.33 turn, so an error of 0.17 turn is enough. With products of single filter outputs, the frames of ``measure_sts_ppm_4096`` (about 5 dB per symbol) gave angle errors of 0.053, 0.055 and 0.084 turn RMS at lags 1, 2 and 4, with tails up to 0.36 turn, and 11 of 200 estimates fell more than 40 kHz off (up to 670 kHz). Four of them came from the lag-1 angle (one wrap and three errors beyond a quarter turn) and seven from the steps to lags 2 and 4. The symbol also turns by a third of a turn within the span of the filter at that offset, which costs another 1.4 dB. The pulse-filtered products raise the signal-to-noise ratio of every product by about 2.4 dB on average and remove these failures.

The table gives the error of the estimate against the true carrier offset. The matched filter outputs of the C reference model were recorded for every frame, and each rule was applied to them, with the exact vectoring angle in place of the CORDIC. RMS errors count the frames within 120 kHz.

.. list-table::
   :header-rows: 1

   * - Frames
     - Per symbol
     - Products
     - RMS error
     - Largest error
     - Beyond 40 kHz
   * - ``measure_timing``, up to 40 ppm
     - 8 dB
     - ``y``
     - 9.4 kHz
     - 28 kHz
     - 0 of 200
   * - ``measure_timing``, up to 40 ppm
     - 8 dB
     - ``w``
     - 7.2 kHz
     - 19 kHz
     - 0 of 200
   * - ``measure_cfo``, 36 to 40 ppm
     - 8 dB
     - ``w``
     - 8.3 kHz
     - 22 kHz
     - 0 of 200
   * - ``measure_sts_ppm_4096``, 36 to 40 ppm
     - 5 dB
     - ``y``
     - 17.9 kHz
     - 670 kHz
     - 11 of 200
   * - ``measure_sts_ppm_4096``, 36 to 40 ppm
     - 5 dB
     - ``w``
     - 11.9 kHz
     - 49 kHz
     - 1 of 200

All rows use ``N = 8``. The ``measure_cfo`` row is the bit-exact result of ``make -f dv/tb/Makefile measure-cfo``, where 4 of the 200 estimates lie more than 20 kHz off. The turn of the symbol within the span of the filter explains most of the difference from the first two rows. The timing operating point is 8 dB per symbol at the matched filter peak, at which a 32-symbol preamble commits about 19 passes and so reaches about 20.8 dB CIR peak-to-noise. A larger ``N`` delays the coherent start by ``N - 8`` symbols, which a 32-symbol preamble cannot spare.

Preamble test
~~~~~~~~~~~~~

The test is made only on a strong candidate. A preamble repeats with the symbol, so its outputs ``w[i]`` at the peak keep their magnitude and turn by the carrier advance from one symbol to the next, and every ``|Z[D]|`` is close to the energy of the products it sums. Within one symbol the four quarters of the code add in phase too, so ``|Zq|`` is close to the energy of its terms. The STS and the payload change sign at random from pulse to pulse, and noise has no relation between symbols, so their products add with random phases. The test compares the magnitudes of the sums with the energy of their terms:

.. code-block:: text

    W[D] = sum over i = 2+D .. N+1 of  |w[i]|^2 + |w[i-D]|^2
    Wq   = sum over i = 2 .. N+1, m = 0 .. 2 of  |Q[m+1][t[i]]|^2 + |Q[m][t[i]]|^2
    X    = sum of x[D],  W = sum of W[D]           for N >= 5
    X    = sum of x[D] + xq,  W = sum of W[D] + Wq   for N = 2 to 4
    X    = xq,  W = Wq                              for N = 1
    pass when  W >= 1024  and  512 * X  >=  TRN_ACQ_PRE_RATIO * W

The sums over ``D`` run over the lags used. ``Wq`` is exact in 36 bits, and ``xq`` is the value of ``x`` after the last iteration of the CORDIC on ``Zq``. With ``N`` up to 4 the quarter products join the test, because one to five symbol products alone let about a third of the STS candidates through. With ``N`` from 5 on they are left out, because a quarter holds a quarter of the code and its products lose 6 dB against the symbol products, which would drop preambles at 5 dB per symbol.

 ``|w|^2`` is the sum of the squares of both rails, and ``W[D]`` is exact in 35 bits. ``x[D]`` is the value of ``x`` after the last iteration of the CORDIC on ``Z[D]`` (see Angles), which is ``|Z[D]|`` times the CORDIC gain of 1.64676 within a few units. ``TRN_ACQ_PRE_RATIO`` is 274, so the test asks for a ratio ``2 * |Z[D]| / W[D]`` of at least 0.650 averaged over the lags. The ratio is at most 1 for any signal. A candidate with ``W`` below 1,024 fails, because at such small outputs the rounding of the CORDIC, up to about 15 units of ``x`` per sum, would decide the test, and a frame that small cannot be received.

For a preamble with ``w`` at a signal-to-noise ratio ``gamma`` the ratio is about ``gamma / (1 + gamma)``. With the reset ``N = 8`` (17 products over the lags 1, 2 and 4), a Gaussian model of ``w`` gives these rates:

.. list-table::
   :header-rows: 1

   * - Input at the peak
     - Candidates that pass
   * - Noise alone, complex
     - 1.0%
   * - Pulses of random sign in one phase
     - 1.4%
   * - Preamble, ``w`` at 2.4 dB (0 dB per symbol at the filter peak)
     - 54%
   * - Preamble, ``w`` at 5 dB
     - 89%
   * - Preamble, ``w`` at 7.4 dB
     - 99.5%
   * - Preamble, ``w`` at 10.4 dB (timing operating point)
     - 100%

The STS passes more often than the Gaussian model gives. Its pulses come every 16 samples, so with ``P`` an odd multiple of 8 the peak output holds large values only on every other symbol, and the sums of the even lags rest on few terms. In a run of ``make measure-recovery`` at ``P`` = 248, 4 of 91 candidates on the STS and on the noise after it reached the ratio of 0.65, and every candidate on a preamble was above 0.9. A candidate that passes on such a signal is ended by the preamble check of the accumulator.

A candidate that fails costs no search time, because the search restarted when the candidate was found. The rates above apply to strong candidates only. A preamble at 0 dB per symbol at the filter peak rarely gives a strong candidate, because it crosses late in the search and near the threshold.

Search restart
~~~~~~~~~~~~~~

At every candidate the unit sends ``acq_srch_restart`` with

.. code-block:: text

    acq_srch_origin = O_r = idx[e] + 1 + m*P,  m = ceil(256 / P)

where ``e`` is the element that ends the pass in which the candidate is found. ``O_r`` is the start of the first pass that begins at least 256 outputs after that pass ends, one pass later for ``P`` of 256 and more and two passes later for shorter ones. The accumulator then starts a new search at output ``O_r``, whose first pass writes the magnitudes without reading, so no sum keeps the energy of the signal that gave the candidate. The detector restarts with it:

- ``C`` becomes 0, and every pass whose first element has ``idx[e] < O_r`` takes no decision.
- The first pass whose first element has ``idx[e] >= O_r`` is numbered 1, and the passes after it 2, 3 and so on, as after an up step (see Gain steps).

The carrier estimate of the candidate is not affected, because it reads the matched filter outputs and not the sums. When the candidate passes, the accumulator ends the search at ``acq_coh_start`` as usual. When it fails, nothing more is sent, and the restarted search goes on and gives the next candidate by the same rules. A search that stays on one candidate's signal, such as a preamble that repeated the crossing while its candidate was tested, confirms again in its third pass at the earliest with the reset ``CONFIRM``.

Gain tags are taken through the carrier estimate as in search. An up step whose range reaches past ``O_r`` numbers the passes from the end of its range, by the Gain steps rules. The acquisition timeout of the sequencer lets a candidate that is under test when the timeout falls due finish its test (see the sequencer specification, Acquisition timeout).

NCO load and coherent start
---------------------------

The NCO is loaded with phase zero at the sample

.. code-block:: text

    acq_nco_index = t[N+1] + TRN_NCO_LEAD = n_pk + (N+1)*P + 768

Coherent accumulation starts one symbol after the load, so that the filter holds only derotated samples of the new frequency, at the origin

.. code-block:: text

    acq_coh_origin = n_pk - P/4 + m*P,  with the smallest integer m for which
                     acq_coh_origin - (acq_nco_index + P) >= 0

where the difference is taken as a signed 32-bit number. The origin places the peak ``P/4`` samples after tap 0 of every coherent pass.

When the candidate passes, ``acq_detect`` is sent with ``acq_peak_index = n_pk``, and ``acq_nco_load``, ``acq_cfo_done`` and ``acq_coh_start`` follow together in the next cycle with the values above, once per attempt. ``acq_coh_strong`` is high with ``acq_coh_start`` when the candidate is strong. After that the unit only keeps the matched filter running until ``seq_stop``.

Latency and margins
-------------------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - Sample ``n`` on ``fe_i`` to output ``n`` on ``acq_mf_i`` and ``acq_mag``
     - 6
   * - Configuration to filter coefficients after ``seq_start``
     - at most 16
   * - Returned element that ends a pass to the candidate
     - 4
   * - Returned element that ends a pass to ``acq_srch_restart``
     - 5
   * - End of pass ``n-1`` (returned) to ``T[n]`` ready
     - 29
   * - Output ``t[N+1]`` on ``acq_mf_i`` to ``acq_detect``
     - at most 90 (33 when ``N = 1``)
   * - Output ``t[N+1]`` on ``acq_mf_i`` to the load and start events, or to the cycle in which a failed candidate leaves test
     - at most 91 (34 when ``N = 1``)
   * - ``acq_srch_restart`` to output ``acq_srch_origin`` on ``acq_mf_i``
     - at least 70

The carrier latency depends on ``N``, which sets the sums that pass through the CORDIC, and on the lane of ``t[N+1]``. The table gives the cycles from output ``t[N+1]`` on ``acq_mf_i`` to ``acq_detect``.

.. list-table::
   :header-rows: 1

   * - ``N``
     - CORDIC passes
     - ``t[N+1]`` in lane 2
     - ``t[N+1]`` in lane 0 or 1
   * - 1
     - ``Zq``
     - 33
     - 33
   * - 2
     - ``Z[1]``, ``Zq``
     - 44
     - 43
   * - 3 and 4
     - ``Z[1]``, ``Z[2]``, ``Zq``
     - 65
     - 64
   * - 5 to 8
     - ``Z[1]``, ``Z[2]``, ``Z[4]``
     - 69
     - 68
   * - 9 to 15
     - ``Z[1]``, ``Z[2]``, ``Z[4]``, ``Z[8]``
     - 90
     - 89

The load and start events follow one cycle after ``acq_detect``. A candidate that fails leaves test in the cycle in which those events would have been sent, and ``acq_testing`` is low from the next cycle. A weak candidate takes the same time as a strong one. The preamble test adds no cycle, because its comparison runs while the frequency word is scaled. When ``N`` is 2 to 4, the quarter products of every capture are formed after its lag products, so those of the last capture are complete long before the CORDIC reaches ``Zq``.

The strength of a candidate is known 15 cycles after the returned element that ends its pass, when the floor ``M[n]`` of that pass leaves the threshold pipeline. The test reads it only at its decision, at least 35 cycles after that element even with ``N = 1``, and the checker flags a strength that is late.

The threshold of pass ``n`` is ready before pass ``n`` ends, because the shortest pass (``P = 128``) lasts 42 or 43 cycles. The floor ``M[n-1]`` comes out of the same pipeline about 15 cycles after the end of pass ``n-1``, so it is ready when the clip of pass ``n+1`` is set at the end of pass ``n``. The checker flags a threshold or a floor that is late.

The first carrier output ``t[2]`` must not have passed the capture point when the candidate is found. In the worst case (``P = 128`` and the crossing element at position 0) ``t[2]`` reaches the capture point, filter stage 2, 38 cycles after the element that ends the pass leaves the filter. The first capture test comes 5 cycles after the accumulator returns that element. The accumulator must therefore return the sum of matched filter output ``n`` at most 29 cycles after ``n`` was on ``acq_mag``, which leaves 5 cycles of slack. The checker flags a capture that is missed.

The sample ``acq_nco_index`` is 768 samples, exactly 256 cycles, after ``t[N+1]``. Count from the cycle in which sample ``t[N+1]`` is on ``fe_i``. The events are sent at most 97 cycles later, and with the front end latency of 12 cycles the sample ``acq_nco_index`` is on the pins 244 cycles later. The load therefore reaches the front end at least 147 cycles before its sample is on the pins, against the 64 required. ``acq_coh_origin`` is at least ``P`` samples after the load, so the start reaches the accumulator more than 200 cycles before the origin leaves the filter, against the 32 required. The restart origin is at least 256 outputs after the element that ends the candidate pass, which is returned 10 cycles after it was on ``acq_mag``, so ``acq_srch_restart`` reaches the accumulator at least 70 cycles before the output ``acq_srch_origin`` leaves the filter, against the 32 required.

The bound checker asserts the carrier latencies of the table, the restart latency, the load lead, the start lead and the 32 cycles of restart lead that the accumulator needs in every simulation of the unit, that is in ``make test`` and in the unit testbench ``make -f dv/unit/mf/Makefile run``.
