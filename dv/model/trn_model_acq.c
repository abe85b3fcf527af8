/* Trnava-UWB model acquisition */

#include <string.h>

#include "trn_model_int.h"

static const int trn_acq_atan[15] = {8192, 4836, 2555, 1297, 651, 326, 163, 81,
                                     41,   20,   10,   5,    3,    1,   1};

/* Threshold factors H(k, n) for n = 2 .. 63, 10 fraction bits, as listed in
   the acquisition specification */
static const uint16_t trn_acq_thr_table[TRN_ACQ_THR_PASSES - 1][7] = {
    {14882, 15571, 16171, 16595, 16839, 16968, 17033},
    {10118,  9378,  9384,  9538,  9655,  9723,  9760},
    { 8751,  7339,  7080,  7121,  7190,  7236,  7261},
    { 8202,  6349,  5913,  5883,  5923,  5957,  5977},
    { 7955,  5781,  5209,  5125,  5144,  5169,  5186},
    { 7837,  5425,  4740,  4611,  4613,  4632,  4646},
    { 7779,  5189,  4406,  4238,  4226,  4239,  4251},
    { 7750,  5026,  4157,  3954,  3930,  3939,  3949},
    { 7736,  4912,  3967,  3731,  3695,  3701,  3709},
    { 7729,  4830,  3817,  3551,  3505,  3507,  3514},
    { 7726,  4771,  3697,  3403,  3347,  3345,  3351},
    { 7724,  4727,  3600,  3279,  3213,  3208,  3213},
    { 7723,  4695,  3520,  3174,  3099,  3091,  3095},
    { 7723,  4671,  3454,  3084,  2999,  2989,  2992},
    { 7722,  4654,  3398,  3005,  2912,  2899,  2901},
    { 7722,  4641,  3351,  2937,  2835,  2819,  2820},
    { 7722,  4631,  3312,  2877,  2767,  2748,  2749},
    { 7722,  4624,  3278,  2823,  2705,  2684,  2684},
    { 7722,  4618,  3249,  2776,  2650,  2626,  2625},
    { 7722,  4614,  3224,  2733,  2600,  2573,  2572},
    { 7722,  4611,  3203,  2695,  2554,  2525,  2523},
    { 7722,  4609,  3185,  2661,  2512,  2481,  2478},
    { 7722,  4607,  3169,  2630,  2474,  2440,  2436},
    { 7722,  4606,  3156,  2602,  2439,  2402,  2398},
    { 7722,  4605,  3144,  2576,  2406,  2367,  2362},
    { 7722,  4604,  3134,  2552,  2376,  2335,  2329},
    { 7722,  4603,  3125,  2531,  2348,  2304,  2297},
    { 7722,  4603,  3117,  2511,  2321,  2276,  2268},
    { 7722,  4603,  3110,  2494,  2297,  2249,  2241},
    { 7722,  4602,  3104,  2477,  2274,  2224,  2215},
    { 7722,  4602,  3099,  2462,  2253,  2200,  2191},
    { 7722,  4602,  3095,  2448,  2233,  2178,  2168},
    { 7722,  4602,  3091,  2435,  2214,  2157,  2146},
    { 7722,  4602,  3088,  2423,  2196,  2137,  2125},
    { 7722,  4602,  3085,  2412,  2179,  2118,  2106},
    { 7722,  4602,  3082,  2402,  2163,  2100,  2087},
    { 7722,  4602,  3080,  2392,  2149,  2083,  2069},
    { 7722,  4602,  3078,  2384,  2134,  2066,  2052},
    { 7722,  4602,  3076,  2376,  2121,  2051,  2036},
    { 7722,  4602,  3075,  2368,  2108,  2036,  2020},
    { 7722,  4602,  3073,  2361,  2096,  2022,  2005},
    { 7722,  4602,  3072,  2354,  2085,  2008,  1991},
    { 7722,  4602,  3071,  2348,  2074,  1995,  1977},
    { 7722,  4602,  3070,  2343,  2063,  1982,  1964},
    { 7722,  4602,  3070,  2337,  2054,  1971,  1952},
    { 7722,  4602,  3069,  2333,  2044,  1959,  1939},
    { 7722,  4602,  3068,  2328,  2035,  1948,  1928},
    { 7722,  4602,  3068,  2324,  2027,  1937,  1916},
    { 7722,  4602,  3067,  2320,  2018,  1927,  1906},
    { 7722,  4602,  3067,  2316,  2011,  1917,  1895},
    { 7722,  4602,  3067,  2313,  2003,  1908,  1885},
    { 7722,  4602,  3066,  2309,  1996,  1899,  1875},
    { 7722,  4602,  3066,  2306,  1989,  1890,  1866},
    { 7722,  4602,  3066,  2304,  1983,  1881,  1856},
    { 7722,  4602,  3066,  2301,  1976,  1873,  1847},
    { 7722,  4602,  3065,  2299,  1970,  1865,  1839},
    { 7722,  4602,  3065,  2296,  1965,  1857,  1830},
    { 7722,  4602,  3065,  2294,  1959,  1850,  1822},
    { 7722,  4602,  3065,  2292,  1954,  1843,  1815},
    { 7722,  4602,  3065,  2290,  1949,  1836,  1807},
    { 7722,  4602,  3065,  2288,  1944,  1829,  1799},
    { 7722,  4602,  3065,  2287,  1939,  1822,  1792},
};

int trn_model_thr_factor(int k, int n) {
  if (k < 1) k = 1;
  if (k > 7) k = 7;
  if (n < 2) return 0;
  if (n > TRN_ACQ_THR_PASSES) n = TRN_ACQ_THR_PASSES;
  return trn_acq_thr_table[n - 2][k - 1];
}

/* Angle of a complex sum in turns times 2^16, and the final x of the
   vectoring CORDIC */
int trn_model_acq_vector(int64_t re, int64_t im, int64_t *x_out) {
  int64_t x;
  int64_t y;
  int64_t z;
  int i;

  if (re < 0) {
    x = -re;
    y = -im;
    z = -32768;
  } else {
    x = re;
    y = im;
    z = 0;
  }
  for (i = 0; i < 15; i++) {
    int64_t xs = trn_asr(x, i);
    int64_t ys = trn_asr(y, i);
    if (y >= 0) {
      x = x + ys;
      y = y - xs;
      z = z + trn_acq_atan[i];
    } else {
      x = x - ys;
      y = y + xs;
      z = z - trn_acq_atan[i];
    }
  }
  if (x_out) *x_out = x;
  return (int)trn_sext((uint64_t)z, 16);
}

int trn_model_acq_angle(int64_t re, int64_t im) {
  return trn_model_acq_vector(re, im, NULL);
}

/* Quarter of code chip j */
static int trn_quarter(int j, int length) {
  int b1 = (length + 3) / 4;
  int b2 = (2 * length + 3) / 4;
  int b3 = (3 * length + 3) / 4;
  return (j >= b1) + (j >= b2) + (j >= b3);
}

/* Matched filter over a sample array, for unit testbenches */
int trn_model_mf(const int *code, int length, int s16, const int *x_i,
                 const int *x_q, int count, int *y_i, int *y_q) {
  int spread = s16 ? 16 : 4;
  int n;
  int j;
  for (n = 0; n < count; n++) {
    int si = 0;
    int sq = 0;
    for (j = 0; j < length; j++) {
      int at = n - 2 * spread * (length - 1 - j);
      if (at < 0 || !code[j]) continue;
      si += code[j] * x_i[at];
      sq += code[j] * x_q[at];
    }
    y_i[n] = si;
    y_q[n] = sq;
  }
  return count;
}

int trn_model_mf_quarters(const int *code, int length, int s16,
                          const int *x_i, const int *x_q, int count,
                          int *quarter_i, int *quarter_q) {
  int spread = s16 ? 16 : 4;
  int n;
  int j;
  for (n = 0; n < count; n++) {
    int m;
    for (m = 0; m < 4; m++) {
      quarter_i[4 * n + m] = 0;
      quarter_q[4 * n + m] = 0;
    }
    for (j = 0; j < length; j++) {
      int at = n - 2 * spread * (length - 1 - j);
      int q = trn_quarter(j, length);
      if (at < 0 || !code[j]) continue;
      quarter_i[4 * n + q] += code[j] * x_i[at];
      quarter_q[4 * n + q] += code[j] * x_q[at];
    }
  }
  return count;
}

void trn_acq_arm(trn_ctx *ctx) {
  trn_acq_state *a = &ctx->acq;
  const trn_cfg *c = &ctx->cfg;
  int j;

  memset(a, 0, sizeof(*a));
  a->leak = c->acq_leak_shift ? c->acq_leak_shift : 1;
  for (j = 0; j < TRN_ACQ_OUT_RING; j++) a->out_index[j] = -1;
  a->symbols = c->acq_cfo_symbols ? c->acq_cfo_symbols : 1;
  a->taps = 0;
  for (j = 0; j < c->length && j < TRN_L_MAX; j++) {
    if (!c->code[j]) continue;
    a->tap_delay[a->taps] = 2 * c->spread * (c->length - 1 - j);
    a->tap_sign[a->taps] = c->code[j];
    a->tap_quarter[a->taps] = trn_quarter(j, c->length);
    a->taps++;
  }
}

/* Take one gain tag of the front end */
void trn_acq_tag(trn_ctx *ctx, int64_t index, int ratio) {
  trn_acq_state *a = &ctx->acq;
  const trn_cfg *c = &ctx->cfg;
  int64_t reach = index + 2 * (int64_t)c->spread * (c->length - 1) +
                  TRN_ACQ_PULSE_DELAY + 1;

  /* Restart only for up steps that reach an output of the attempt */
  if (a->detected || ratio <= TRN_ACQ_UNITY_RATIO || reach <= c->period)
    return;

  /* Extend the last range when the tag leads the return of its last element.
     The bound is counted in samples. The tag leads its sample by SETTLE
     cycles at the pins, and a sample takes 28 cycles from the pins to its
     sum */
  if (a->restart_seen) {
    int64_t last = (a->restart_at - 1) / c->period * c->period + c->period - 1;
    if (index <= last + 3 * (int64_t)c->agc_settle + 81) {
      if (!a->restart_pending) {
        /* Give the pass opened at R its number back, because the model has
           already started it as pass 1 */
        a->restart_pending = 1;
        a->pass_number = a->restart_number;
      }
      a->restart_at = reach;
      return;
    }
  }
  a->restart_seen = 1;
  a->restart_pending = 1;
  a->restart_from = index + 3;
  a->restart_at = reach;
}

/* Push cycle in which output n is on acq_mf_i and acq_mag. Sample n is on
   the pins in push n / 3 and passes the front end and the matched filter. */
static int64_t trn_acq_output_cycle(int64_t n) {
  return n / TRN_LANES + TRN_FE_LAT + TRN_MF_LAT;
}

/* Open the cycles under test of a new candidate */
static void trn_acq_test_open(trn_acq_state *a, int64_t first) {
  int slot;
  if (a->test_count == TRN_ACQ_TESTS) {
    a->test_head = (a->test_head + 1) % TRN_ACQ_TESTS;
    a->test_count--;
  }
  slot = (a->test_head + a->test_count) % TRN_ACQ_TESTS;
  a->test_first[slot] = first;
  a->test_last[slot] = INT64_MAX;
  a->test_count++;
}

/* Close the cycles under test of the newest candidate */
static void trn_acq_test_close(trn_acq_state *a, int64_t last) {
  if (a->test_count)
    a->test_last[(a->test_head + a->test_count - 1) % TRN_ACQ_TESTS] = last;
}

/* acq_testing and acq_srch_restart in push cycle c. The model runs ahead
   of the pushes, so the spans of later candidates may already be known. */
int trn_acq_testing(trn_ctx *ctx, int64_t cycle, int *restart) {
  trn_acq_state *a = &ctx->acq;
  int testing = 0;
  int k;

  while (a->test_count && a->test_last[a->test_head] < cycle) {
    a->test_head = (a->test_head + 1) % TRN_ACQ_TESTS;
    a->test_count--;
  }
  *restart = 0;
  for (k = 0; k < a->test_count; k++) {
    int slot = (a->test_head + k) % TRN_ACQ_TESTS;
    if (a->test_first[slot] == cycle) *restart = 1;
    if (a->test_first[slot] <= cycle && cycle <= a->test_last[slot])
      testing = 1;
  }
  return testing;
}

int trn_acq_testing_at(trn_ctx *ctx, int64_t cycle) {
  const trn_acq_state *a = &ctx->acq;
  int k;
  for (k = 0; k < a->candidates && k < TRN_ACQ_CANDIDATE_LOG; k++) {
    const trn_acq_candidate_record *r = &a->log[k];
    if (cycle > r->found_cycle && (r->leave_cycle < 0 || cycle <= r->leave_cycle))
      return 1;
  }
  return 0;
}

/* Keep the record of the newest candidate in the attempt log */
static void trn_acq_log(trn_ctx *ctx) {
  trn_acq_state *a = &ctx->acq;
  int slot = a->candidates - 1;
  if (slot >= 0 && slot < TRN_ACQ_CANDIDATE_LOG) a->log[slot] = a->current;
}

static void trn_acq_log_print(trn_ctx *ctx, const char *what) {
  const trn_acq_candidate_record *r = &ctx->acq.current;
  if (!ctx->debug) return;
  fprintf(stderr,
          "acq: candidate %d %s peak %lld%s x %lld W %lld cycles %lld to "
          "%lld origin %lld\n",
          ctx->acq.candidates - 1, what, (long long)r->peak_index,
          r->strong ? " strong" : " weak", (long long)r->x_sum,
          (long long)r->w_sum, (long long)r->found_cycle,
          (long long)r->leave_cycle, (long long)r->origin);
}

/* Start the search again at origin. The candidate under test goes on. */
static void trn_acq_restart(trn_ctx *ctx, int64_t origin) {
  trn_acq_state *a = &ctx->acq;
  a->confirm = 0;
  a->pass_open = 0;
  a->search_resume = origin;
  a->search_restart_open = 1;
  ctx->trace[TRN_TRACE_RESTART_ORIGIN] = origin;
  trn_pac_srch_restart(ctx, origin);
}

/* Take a candidate at the end of pass n, replace the one under test by a
   far one, or leave it alone */
static void trn_acq_candidate_check(trn_ctx *ctx, int64_t n, int pass,
                                    uint64_t floor) {
  trn_acq_state *a = &ctx->acq;
  const trn_cfg *c = &ctx->cfg;
  int64_t period = c->period;
  int64_t found = trn_acq_output_cycle(n) + TRN_ACQ_RETURN_LAT +
                  TRN_ACQ_CANDIDATE_LAT;
  int64_t steps = (TRN_ACQ_RESTART_GAP + period - 1) / period;
  trn_acq_candidate_record *r = &a->current;

  /* A passed candidate is the detection from its acq_detect cycle on, and
     a candidate found in that cycle loses against it */
  if (a->detect_pending && found >= a->detect_cycle) {
    a->detected = 1;
    return;
  }
  if (a->confirm < c->acq_confirm + 1) return;

  /* Leave a near candidate under test alone, and drop it for a far one */
  if (a->candidate || a->detect_pending ||
      (a->fail_pending && found <= a->leave_cycle)) {
    int64_t distance =
        ((a->pass_max_position - a->candidate_position) % period + period) %
        period;
    if (distance <= TRN_ACQ_SPAN || distance >= period - TRN_ACQ_SPAN) return;
    r->passed = 0;
    r->replaced = 1;
    r->leave_cycle = found;
    trn_acq_log(ctx);
    trn_acq_test_close(a, found);
    trn_acq_log_print(ctx, "replaced");
  }
  a->detect_pending = 0;
  a->fail_pending = 0;

  /* Start the carrier estimate of the new candidate */
  a->candidate = 1;
  a->candidate_passes = a->search_pass;
  a->candidate_position = a->pass_max_position;
  a->strong = (uint64_t)a->pass_max >= TRN_ACQ_STRONG * floor;
  a->peak_index = a->pass_max_index - TRN_ACQ_PULSE_DELAY;
  a->zq_i = 0;
  a->zq_q = 0;
  a->wq = 0;
  memset(a->cap_i, 0, sizeof(a->cap_i));
  memset(a->cap_q, 0, sizeof(a->cap_q));
  memset(r, 0, sizeof(*r));
  r->end_index = n;
  r->peak_index = a->peak_index;
  r->pass_number = pass;
  r->strong = a->strong;
  r->found_cycle = found;
  r->leave_cycle = -1;
  r->origin = n + 1 + steps * period;
  a->candidates++;
  ctx->trace[TRN_TRACE_CANDIDATES] = a->candidates;
  trn_acq_log(ctx);
  trn_acq_test_open(a, found + 1);
  if (ctx->debug)
    fprintf(stderr, "acq: candidate %d at pass %d number %d peak %lld%s\n",
            a->candidates - 1, a->search_pass, pass, (long long)a->peak_index,
            a->strong ? " strong" : " weak");
  trn_acq_restart(ctx, r->origin);
}

/* Take one returned search sum */
void trn_acq_search_result(trn_ctx *ctx, int64_t n, int position,
                           uint32_t sum) {
  trn_acq_state *a = &ctx->acq;
  const trn_cfg *c = &ctx->cfg;
  int period = c->period;
  uint64_t clipped = sum;
  int pass;
  int crosses = 0;
  uint64_t floor;

  if (ctx->unit_mode) {
    ctx->unit.last_sum = sum;
    ctx->unit.last_position = position;
    return;
  }
  if (a->detected || n < a->search_resume) return;

  /* Open a pass, numbered 1 again after a search restart or an up step */
  if (!a->pass_open) {
    a->pass_open = 1;
    a->pass_first_index = n;
    a->pass_blocked = 0;
    a->pass_number++;
    if (a->search_restart_open) {
      a->search_restart_open = 0;
      a->pass_number = 1;
    }
    if (a->restart_pending && n >= a->restart_at) {
      a->restart_pending = 0;
      a->restart_number = a->pass_number;
      a->pass_number = 1;
    }
    a->pass_max = sum;
    a->pass_max_position = position;
    a->pass_max_index = n;
    a->pass_sum = 0;
  } else if (sum > a->pass_max) {
    a->pass_max = sum;
    a->pass_max_position = position;
    a->pass_max_index = n;
  }

  /* Block the decision of a pass that mixes gain levels */
  if (a->restart_pending && n >= a->restart_from &&
      a->pass_first_index < a->restart_at)
    a->pass_blocked = 1;

  /* Sum the clipped floor from pass 3 on */
  pass = a->pass_number;
  if (pass >= 3 && clipped > TRN_ACQ_CLIP * a->floor_prev2)
    clipped = TRN_ACQ_CLIP * a->floor_prev2;
  a->pass_sum += clipped;
  if (position != period - 1) return;

  /* End of a search pass */
  a->pass_open = 0;
  a->search_pass = (int)((n - period) / period) + 1;
  if (pass >= 2 && !a->pass_blocked) {
    uint64_t g = (uint64_t)c->acq_thr *
                 (uint64_t)trn_model_thr_factor(a->leak, pass);
    a->threshold = (a->floor_prev * g) >> 18;
    crosses = a->pass_max > a->threshold;
  }
  if (ctx->debug)
    fprintf(stderr,
            "acq: pass %d number %d%s largest %u at %d index %lld "
            "threshold %llu\n",
            a->search_pass, pass, a->pass_blocked ? " blocked" : "",
            a->pass_max, a->pass_max_position, (long long)a->pass_max_index,
            (unsigned long long)a->threshold);
  floor = (a->pass_sum * (uint64_t)c->recip_p) >> 24;
  if (floor < TRN_ACQ_FLOOR_MIN) floor = TRN_ACQ_FLOOR_MIN;
  a->floor_prev2 = a->floor_prev;
  a->floor_prev = floor;

  if (crosses) {
    int near = 0;
    if (a->confirm) {
      int diff = a->pass_max_position - a->prev_position;
      near = diff == -1 || diff == 0 || diff == 1 || diff == period - 1 ||
             diff == -(period - 1);
    }
    a->confirm = (a->confirm && near) ? a->confirm + 1 : 1;
    a->prev_position = a->pass_max_position;
  } else {
    a->confirm = 0;
  }
  trn_acq_candidate_check(ctx, n, pass, floor);
}

/* Pulse-filtered output around a capture, scaled back by 4 */
int32_t trn_model_acq_pulse(int32_t before, int32_t centre, int32_t after) {
  return (int32_t)trn_asr((int64_t)before + 2 * (int64_t)centre + after, 2);
}

/* Symbol sum Z[D] and its energy W[D] over w[2] .. w[N+1] */
static void trn_acq_lag_sum(const int32_t *w_i, const int32_t *w_q,
                            int symbols, int lag, int64_t *z_i, int64_t *z_q,
                            int64_t *energy) {
  int i;
  *z_i = 0;
  *z_q = 0;
  *energy = 0;
  for (i = 2 + lag; i <= symbols + 1; i++) {
    int j = i - lag;
    *z_i += (int64_t)w_i[i] * w_i[j] + (int64_t)w_q[i] * w_q[j];
    *z_q += (int64_t)w_q[i] * w_i[j] - (int64_t)w_i[i] * w_q[j];
    *energy += (int64_t)w_i[i] * w_i[i] + (int64_t)w_q[i] * w_q[i] +
               (int64_t)w_i[j] * w_i[j] + (int64_t)w_q[j] * w_q[j];
  }
}

/* Residual frequency word and preamble sums from the lag products */
static int64_t trn_acq_lags(const int32_t *w_i, const int32_t *w_q,
                            int symbols, uint32_t recip, int64_t *x_sum,
                            int64_t *w_sum) {
  int64_t unwrapped = 0;
  int lag;
  int lag_log2 = 0;

  *x_sum = 0;
  *w_sum = 0;

  /* Unwrap each lag with the estimate of the lag before it */
  for (lag = 1; lag <= symbols - 1 && lag <= 8; lag *= 2) {
    int64_t z_i;
    int64_t z_q;
    int64_t energy;
    int64_t x;
    int64_t theta;
    trn_acq_lag_sum(w_i, w_q, symbols, lag, &z_i, &z_q, &energy);
    theta = trn_model_acq_vector(z_i, z_q, &x);
    *x_sum += x;
    *w_sum += energy;
    if (lag == 1) {
      unwrapped = theta;
    } else {
      int64_t e = 2 * unwrapped - theta;
      unwrapped = theta + trn_asr(e + 32768, 16) * 65536;
      lag_log2++;
    }
  }
  return trn_asr(unwrapped * recip, 16 + lag_log2);
}

int64_t trn_model_acq_lag_freq(const int32_t *w_i, const int32_t *w_q,
                               int symbols, uint32_t recip) {
  int64_t x_sum;
  int64_t w_sum;
  return trn_acq_lags(w_i, w_q, symbols, recip, &x_sum, &w_sum);
}

int trn_model_acq_preamble(const int32_t *w_i, const int32_t *w_q,
                           int64_t zq_i, int64_t zq_q, int64_t wq, int symbols,
                           int64_t *x_sum, int64_t *w_sum) {
  int64_t x = 0;
  int64_t w = 0;

  if (symbols > 1) trn_acq_lags(w_i, w_q, symbols, 0, &x, &w);

  /* Add the quarter products while the symbol products are few */
  if (symbols <= 4) {
    int64_t xq;
    trn_model_acq_vector(zq_i, zq_q, &xq);
    x += xq;
    w += wq;
  }
  if (x_sum) *x_sum = x;
  if (w_sum) *w_sum = w;
  return w >= TRN_ACQ_PRE_W_MIN && 512 * x >= TRN_ACQ_PRE_RATIO * w;
}

/* Test the candidate and hold its result for the cycle in which the block
   gives it */
static void trn_acq_candidate_end(trn_ctx *ctx, int64_t n) {
  trn_acq_state *a = &ctx->acq;
  const trn_cfg *c = &ctx->cfg;
  trn_acq_candidate_record *r = &a->current;
  int64_t period = c->period;
  int64_t last = a->peak_index + (int64_t)(a->symbols + 1) * period;
  int64_t detect = trn_acq_detect_cycle(last, a->symbols);
  int64_t f;
  int64_t origin;
  int64_t m;

  a->candidate = 0;
  r->event_index = n;
  if (a->strong)
    r->passed = trn_model_acq_preamble(a->cap_i, a->cap_q, a->zq_i, a->zq_q,
                                       a->wq, a->symbols, &r->x_sum,
                                       &r->w_sum);
  else
    r->passed = 1;

  /* A failed candidate leaves test in the cycle of the load and start
     events that it does not send */
  if (!r->passed) {
    a->fail_pending = 1;
    a->leave_cycle = detect + 1;
    r->leave_cycle = a->leave_cycle;
    trn_acq_test_close(a, a->leave_cycle);
    trn_acq_log(ctx);
    trn_acq_log_print(ctx, "fails");
    return;
  }

  if (a->symbols == 1) {
    int theta_q = trn_model_acq_angle(a->zq_i, a->zq_q);
    f = trn_asr(4 * (int64_t)theta_q * c->recip_p, 16);
  } else {
    f = trn_model_acq_lag_freq(a->cap_i, a->cap_q, a->symbols, c->recip_p);
  }
  a->cfo_freq = (int32_t)trn_sext((uint64_t)((int64_t)c->nco_freq + f), 24);
  a->nco_index = last + TRN_NCO_LEAD;

  /* Place the origin P/4 before a repetition of the peak */
  origin = a->peak_index - period / 4;
  m = (a->nco_index + period - origin + period - 1) / period;
  origin += m * period;
  a->coh_origin = origin;
  r->leave_cycle = detect;
  trn_acq_test_close(a, detect);
  trn_acq_log(ctx);
  trn_acq_log_print(ctx, "passes");
  a->detect_index = r->end_index;

  /* Hold the events until the cycle in which the block sends them, because
     a far candidate can still replace this one and the sequencer races
     acq_detect against its acquisition timeout */
  a->detect_pending = 1;
  a->detect_cycle = detect;
}

/* Cycles from output t[N+1] on acq_mf_i to acq_detect */
int trn_model_acq_detect_latency(int symbols, int lane) {
  int cycles;
  if (symbols <= 1) return 33;
  if (symbols >= 9)
    cycles = 90;
  else if (symbols >= 5)
    cycles = 69;
  else if (symbols >= 3)
    cycles = 65;
  else
    cycles = 44;
  return lane == 2 ? cycles : cycles - 1;
}

/* Push cycle of acq_detect for the carrier target t */
int64_t trn_acq_detect_cycle(int64_t target, int symbols) {
  return trn_acq_output_cycle(target) +
         trn_model_acq_detect_latency(symbols, (int)(target % TRN_LANES));
}

/* Send acq_detect */
void trn_acq_detect_event(trn_ctx *ctx) {
  trn_acq_state *a = &ctx->acq;
  a->detect_pending = 0;
  a->detected = 1;
  a->cfo_pending = 1;
  ctx->trace[TRN_TRACE_DETECT_INDEX] = a->detect_index;
  ctx->trace[TRN_TRACE_PEAK_INDEX] = a->peak_index;
  ctx->trace[TRN_TRACE_SEARCH_PASSES] = a->candidate_passes;
  trn_seq_detect(ctx);
}

/* Send acq_cfo_done with the load and start events, one cycle after
   acq_detect */
void trn_acq_cfo_event(trn_ctx *ctx) {
  trn_acq_state *a = &ctx->acq;
  a->cfo_pending = 0;
  if (ctx->finished) return;

  a->cfo_done = 1;
  if (ctx->debug)
    fprintf(stderr, "acq: peak %lld freq %d nco %lld origin %lld%s\n",
            (long long)a->peak_index, a->cfo_freq, (long long)a->nco_index,
            (long long)a->coh_origin, a->strong ? " strong" : " weak");

  ctx->trace[TRN_TRACE_CFO_FREQ] = a->cfo_freq;
  ctx->trace[TRN_TRACE_NCO_INDEX] = a->nco_index;
  ctx->trace[TRN_TRACE_COH_ORIGIN] = a->coh_origin;

  trn_fe_nco_load(ctx, a->nco_index, a->cfo_freq);
  trn_pac_coh_start(ctx, a->coh_origin, a->strong);
  trn_seq_cfo_done(ctx);
}

/* Take the detection events that are due in push cycle c */
void trn_acq_cycle(trn_ctx *ctx, int64_t cycle) {
  trn_acq_state *a = &ctx->acq;
  if (a->cfo_pending && !ctx->finished) trn_acq_cfo_event(ctx);
  if (a->detect_pending && !ctx->finished && cycle >= a->detect_cycle)
    trn_acq_detect_event(ctx);
}

/* Carrier capture number of output n, or of the output that completes its
   pulse filter */
static void trn_acq_capture_of(const trn_acq_state *a, int64_t period,
                               int64_t n, int *capture, int *filtered) {
  int64_t offset = n - a->peak_index;
  *capture = 0;
  *filtered = 0;
  if (!a->candidate) return;
  if (offset >= 2 * period && offset / period <= a->symbols + 1) {
    if (offset % period == 0) *capture = (int)(offset / period);
    if (offset % period == 1) *filtered = (int)(offset / period);
  }
}

/* Carrier products of a candidate at output n */
static void trn_acq_carrier(trn_ctx *ctx, int64_t n, int32_t y_i, int32_t y_q,
                            const int32_t *quarter_i, const int32_t *quarter_q,
                            int capture, int filtered) {
  trn_acq_state *a = &ctx->acq;

  /* Accumulate the quarter products and their energy */
  if (capture) {
    int m;
    for (m = 0; m < 3; m++) {
      a->zq_i += (int64_t)quarter_i[m + 1] * quarter_i[m] +
                 (int64_t)quarter_q[m + 1] * quarter_q[m];
      a->zq_q += (int64_t)quarter_q[m + 1] * quarter_i[m] -
                 (int64_t)quarter_i[m + 1] * quarter_q[m];
      a->wq += (int64_t)quarter_i[m + 1] * quarter_i[m + 1] +
               (int64_t)quarter_q[m + 1] * quarter_q[m + 1] +
               (int64_t)quarter_i[m] * quarter_i[m] +
               (int64_t)quarter_q[m] * quarter_q[m];
    }
    if (a->symbols == 1) trn_acq_candidate_end(ctx, n);
  }

  /* Filter the capture output with its neighbours */
  if (filtered) {
    int32_t before_i = 0;
    int32_t before_q = 0;
    int32_t centre_i = 0;
    int32_t centre_q = 0;
    int at = (int)((n - 1) & (TRN_ACQ_OUT_RING - 1));
    if (a->out_index[at] == n - 1) {
      centre_i = a->out_i[at];
      centre_q = a->out_q[at];
    }
    at = (int)((n - 2) & (TRN_ACQ_OUT_RING - 1));
    if (a->out_index[at] == n - 2) {
      before_i = a->out_i[at];
      before_q = a->out_q[at];
    }
    a->cap_i[filtered] = trn_model_acq_pulse(before_i, centre_i, y_i);
    a->cap_q[filtered] = trn_model_acq_pulse(before_q, centre_q, y_q);
    if (filtered == a->symbols + 1) trn_acq_candidate_end(ctx, n);
  }
}

/* Matched filter output of a unit testbench */
void trn_unit_acq_output(trn_ctx *ctx, int64_t index, int y_i, int y_q,
                         const int *quarter_i, const int *quarter_q) {
  trn_acq_state *a = &ctx->acq;
  int32_t q_i[4] = {0, 0, 0, 0};
  int32_t q_q[4] = {0, 0, 0, 0};
  int slot = (int)(index & (TRN_ACQ_OUT_RING - 1));
  int capture;
  int filtered;
  int m;

  for (m = 0; m < 4; m++) {
    if (quarter_i) q_i[m] = quarter_i[m];
    if (quarter_q) q_q[m] = quarter_q[m];
  }
  trn_acq_capture_of(a, ctx->cfg.period, index, &capture, &filtered);
  a->out_i[slot] = y_i;
  a->out_q[slot] = y_q;
  a->out_index[slot] = index;
  trn_acq_carrier(ctx, index, y_i, y_q, q_i, q_q, capture, filtered);

  /* Give the result of the test at once, because a unit testbench has no
     cycles to race against */
  if (a->detect_pending) {
    trn_acq_detect_event(ctx);
    trn_acq_cfo_event(ctx);
  }
  a->fail_pending = 0;
}

int64_t trn_acq_candidate(trn_ctx *ctx, int number, int item) {
  const trn_acq_candidate_record *r;
  if (number < 0 || number >= ctx->acq.candidates ||
      number >= TRN_ACQ_CANDIDATE_LOG)
    return 0;
  r = &ctx->acq.log[number];
  switch (item) {
    case TRN_CAND_END_INDEX:
      return r->end_index;
    case TRN_CAND_PEAK_INDEX:
      return r->peak_index;
    case TRN_CAND_PASS_NUMBER:
      return r->pass_number;
    case TRN_CAND_X_SUM:
      return r->x_sum;
    case TRN_CAND_W_SUM:
      return r->w_sum;
    case TRN_CAND_PASSED:
      return r->passed;
    case TRN_CAND_EVENT_INDEX:
      return r->event_index;
    case TRN_CAND_ORIGIN:
      return r->origin;
    case TRN_CAND_STRONG:
      return r->strong;
    case TRN_CAND_REPLACED:
      return r->replaced;
    case TRN_CAND_FOUND_CYCLE:
      return r->found_cycle;
    case TRN_CAND_LEAVE_CYCLE:
      return r->leave_cycle;
    default:
      return 0;
  }
}

void trn_acq_sample(trn_ctx *ctx, int64_t n, int x_i, int x_q) {
  trn_acq_state *a = &ctx->acq;
  const trn_cfg *c = &ctx->cfg;
  int64_t period = c->period;
  int slot = (int)(n & (TRN_X_RING - 1));
  int32_t y_i = 0;
  int32_t y_q = 0;
  int32_t quarter_i[4] = {0, 0, 0, 0};
  int32_t quarter_q[4] = {0, 0, 0, 0};
  int out_slot;
  int32_t z_i;
  int32_t z_q;
  int64_t power;
  uint32_t mag;
  int capture;
  int filtered;
  int k;

  a->x_i[slot] = (int16_t)x_i;
  a->x_q[slot] = (int16_t)x_q;
  if (n < period) return;

  trn_acq_capture_of(a, period, n, &capture, &filtered);

  if (!capture && !filtered && !trn_pac_wants(ctx, n)) return;

  /* Run the filter */
  if (capture) {
    for (k = 0; k < a->taps; k++) {
      int at = (int)((n - a->tap_delay[k]) & (TRN_X_RING - 1));
      quarter_i[a->tap_quarter[k]] += a->tap_sign[k] * a->x_i[at];
      quarter_q[a->tap_quarter[k]] += a->tap_sign[k] * a->x_q[at];
    }
    y_i = quarter_i[0] + quarter_i[1] + quarter_i[2] + quarter_i[3];
    y_q = quarter_q[0] + quarter_q[1] + quarter_q[2] + quarter_q[3];
  } else {
    for (k = 0; k < a->taps; k++) {
      int at = (int)((n - a->tap_delay[k]) & (TRN_X_RING - 1));
      y_i += a->tap_sign[k] * a->x_i[at];
      y_q += a->tap_sign[k] * a->x_q[at];
    }
  }
  /* Combine the adjacent outputs of one pulse */
  out_slot = (int)(n & (TRN_ACQ_OUT_RING - 1));
  a->out_i[out_slot] = y_i;
  a->out_q[out_slot] = y_q;
  a->out_index[out_slot] = n;
  z_i = 0;
  z_q = 0;
  for (k = 0; k < 3; k++) {
    int64_t m = n - TRN_ACQ_PULSE_DELAY - 1 + k;
    int at = (int)(m & (TRN_ACQ_OUT_RING - 1));
    int weight = k == 1 ? 2 : 1;
    if (m < period || a->out_index[at] != m) continue;
    z_i += weight * a->out_i[at];
    z_q += weight * a->out_q[at];
  }
  power = (int64_t)z_i * z_i + (int64_t)z_q * z_q;
  power >>= c->acq_mag_shift;
  mag = (uint32_t)(power > 0xFFFFF ? 0xFFFFF : power);

  trn_pac_mf(ctx, n, y_i, y_q, mag);
  if (ctx->finished) return;

  trn_acq_carrier(ctx, n, y_i, y_q, quarter_i, quarter_q, capture, filtered);
}
