/* Trnava-UWB model acquisition */

#include <string.h>

#include "trn_model_int.h"

static const int trn_acq_atan[15] = {8192, 4836, 2555, 1297, 651, 326, 163, 81,
                                     41,   20,   10,   5,    3,    1,   1};

/* Threshold factors H(k, n) for n = 2 .. 63, 10 fraction bits, as listed in
   the acquisition specification */
static const uint16_t trn_acq_thr_table[TRN_ACQ_THR_PASSES - 1][7] = {
    {19603, 20301, 20940, 21430, 21733, 21896, 21980},
    {13265, 12083, 11941, 12076, 12210, 12292, 12337},
    {11448,  9386,  8901,  8889,  8958,  9011,  9042},
    {10720,  8080,  7369,  7264,  7295,  7331,  7355},
    {10391,  7333,  6448,  6273,  6276,  6301,  6320},
    {10234,  6865,  5835,  5602,  5583,  5600,  5615},
    {10158,  6555,  5400,  5118,  5080,  5090,  5102},
    {10120,  6342,  5078,  4750,  4696,  4700,  4710},
    {10101,  6192,  4832,  4462,  4393,  4392,  4400},
    {10092,  6084,  4638,  4231,  4147,  4141,  4148},
    { 8081,  4957,  3817,  3501,  3439,  3436,  3442},
    { 8079,  4911,  3715,  3372,  3299,  3293,  3298},
    { 8078,  4878,  3631,  3262,  3180,  3170,  3174},
    { 8078,  4853,  3562,  3168,  3076,  3064,  3067},
    { 8078,  4834,  3504,  3086,  2985,  2970,  2972},
    { 8078,  4821,  3455,  3015,  2905,  2887,  2888},
    { 8078,  4811,  3414,  2952,  2834,  2813,  2813},
    { 8077,  4803,  3379,  2896,  2770,  2746,  2746},
    { 8077,  4797,  3349,  2847,  2712,  2686,  2685},
    { 8077,  4793,  3323,  2803,  2660,  2631,  2629},
    { 8077,  4790,  3301,  2763,  2612,  2581,  2578},
    { 8077,  4787,  3282,  2727,  2569,  2535,  2531},
    { 8077,  4786,  3265,  2695,  2529,  2492,  2488},
    { 8077,  4784,  3251,  2665,  2492,  2453,  2448},
    { 8077,  4783,  3239,  2639,  2458,  2417,  2411},
    { 8077,  4782,  3228,  2614,  2427,  2383,  2376},
    { 8077,  4782,  3219,  2592,  2398,  2351,  2344},
    { 8077,  4781,  3211,  2572,  2370,  2321,  2313},
    { 8077,  4781,  3204,  2553,  2345,  2294,  2285},
    { 8077,  4781,  3198,  2536,  2321,  2268,  2258},
    { 8077,  4781,  3193,  2520,  2299,  2243,  2233},
    { 8077,  4781,  3188,  2505,  2278,  2220,  2209},
    { 8077,  4780,  3184,  2492,  2258,  2198,  2186},
    { 8077,  4780,  3180,  2480,  2240,  2177,  2164},
    { 8077,  4780,  3177,  2468,  2223,  2157,  2144},
    { 8077,  4780,  3175,  2458,  2206,  2138,  2125},
    { 8077,  4780,  3172,  2448,  2191,  2121,  2106},
    { 8077,  4780,  3170,  2439,  2176,  2104,  2088},
    { 8077,  4780,  3168,  2430,  2162,  2087,  2071},
    { 8077,  4780,  3167,  2422,  2149,  2072,  2055},
    { 8077,  4780,  3166,  2415,  2136,  2057,  2040},
    { 8077,  4780,  3164,  2408,  2124,  2043,  2025},
    { 8077,  4780,  3163,  2402,  2113,  2030,  2011},
    { 8077,  4780,  3162,  2396,  2102,  2017,  1997},
    { 8077,  4780,  3162,  2391,  2092,  2004,  1984},
    { 8077,  4780,  3161,  2386,  2082,  1992,  1971},
    { 8077,  4780,  3160,  2381,  2073,  1981,  1959},
    { 8077,  4780,  3160,  2376,  2064,  1970,  1948},
    { 8077,  4780,  3159,  2372,  2055,  1959,  1936},
    { 8077,  4780,  3159,  2369,  2047,  1949,  1925},
    { 8077,  4780,  3159,  2365,  2040,  1939,  1915},
    { 8077,  4780,  3158,  2362,  2032,  1930,  1905},
    { 8077,  4780,  3158,  2358,  2025,  1920,  1895},
    { 8077,  4780,  3158,  2356,  2018,  1912,  1885},
    { 8077,  4780,  3158,  2353,  2012,  1903,  1876},
    { 8077,  4780,  3157,  2350,  2006,  1895,  1867},
    { 8077,  4780,  3157,  2348,  2000,  1887,  1858},
    { 8077,  4780,  3157,  2346,  1994,  1879,  1850},
    { 8077,  4780,  3157,  2344,  1988,  1872,  1842},
    { 8077,  4780,  3157,  2342,  1983,  1864,  1834},
    { 8077,  4780,  3157,  2340,  1978,  1857,  1826},
    { 8077,  4780,  3157,  2338,  1973,  1851,  1819},
};

int trn_model_thr_factor(int k, int n) {
  if (k < 1) k = 1;
  if (k > 7) k = 7;
  if (n < 2) return 0;
  if (n > TRN_ACQ_THR_PASSES) n = TRN_ACQ_THR_PASSES;
  return trn_acq_thr_table[n - 2][k - 1];
}

/* Angle of a complex sum in turns times 2^16 */
int trn_model_acq_angle(int64_t re, int64_t im) {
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
  return (int)trn_sext((uint64_t)z, 16);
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
  if (a->detected) return;

  /* Keep the largest sum, the first on a tie */
  if (!a->pass_open) {
    a->pass_open = 1;
    a->pass_max = sum;
    a->pass_max_position = position;
    a->pass_max_index = n;
    a->pass_sum = 0;
  } else if (sum > a->pass_max) {
    a->pass_max = sum;
    a->pass_max_position = position;
    a->pass_max_index = n;
  }

  /* Sum the clipped floor from pass 3 on */
  pass = a->search_pass + 1;
  if (pass >= 3 && clipped > TRN_ACQ_CLIP * a->floor_prev2)
    clipped = TRN_ACQ_CLIP * a->floor_prev2;
  a->pass_sum += clipped;
  if (position != period - 1) return;

  /* End of a search pass */
  a->pass_open = 0;
  a->search_pass = pass;
  if (pass >= 2) {
    uint64_t g = (uint64_t)c->acq_thr *
                 (uint64_t)trn_model_thr_factor(a->leak, pass);
    a->threshold = (a->floor_prev * g) >> 18;
    crosses = a->pass_max > a->threshold;
  }
  if (ctx->debug)
    fprintf(stderr, "acq: pass %d largest %u at %d index %lld threshold %llu\n",
            pass, a->pass_max, a->pass_max_position,
            (long long)a->pass_max_index, (unsigned long long)a->threshold);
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
  if (a->confirm >= c->acq_confirm + 1) {
    a->detected = 1;
    a->peak_index = a->pass_max_index - TRN_ACQ_PULSE_DELAY;
    a->detect_index = n;
    ctx->trace[TRN_TRACE_DETECT_INDEX] = n;
    ctx->trace[TRN_TRACE_PEAK_INDEX] = a->peak_index;
    ctx->trace[TRN_TRACE_SEARCH_PASSES] = pass;
    trn_seq_detect(ctx);
  }
}

/* Finish the carrier estimate and start coherent accumulation */
static void trn_acq_cfo_finish(trn_ctx *ctx) {
  trn_acq_state *a = &ctx->acq;
  const trn_cfg *c = &ctx->cfg;
  int64_t period = c->period;
  int theta_q = trn_model_acq_angle(a->zq_i, a->zq_q);
  int64_t f;
  int64_t origin;
  int64_t m;

  if (a->symbols == 1) {
    f = trn_asr(4 * (int64_t)theta_q * c->recip_p, 16);
  } else {
    int theta_s = trn_model_acq_angle(a->zs_i, a->zs_q);
    int64_t d = 4 * (int64_t)theta_q - theta_s;
    int64_t wrap = trn_asr(d + 32768, 16);
    int64_t theta_t = theta_s + wrap * 65536;
    f = trn_asr(theta_t * c->recip_p, 16);
  }
  a->cfo_freq = (int32_t)trn_sext((uint64_t)((int64_t)c->nco_freq + f), 24);
  a->nco_index = a->peak_index + (int64_t)(a->symbols + 1) * period + TRN_NCO_LEAD;

  /* Place the origin P/4 before a repetition of the peak */
  origin = a->peak_index - period / 4;
  m = (a->nco_index + period - origin + period - 1) / period;
  origin += m * period;
  a->coh_origin = origin;
  a->cfo_done = 1;
  if (ctx->debug)
    fprintf(stderr, "acq: peak %lld freq %d nco %lld origin %lld\n",
            (long long)a->peak_index, a->cfo_freq, (long long)a->nco_index,
            (long long)a->coh_origin);

  ctx->trace[TRN_TRACE_CFO_FREQ] = a->cfo_freq;
  ctx->trace[TRN_TRACE_NCO_INDEX] = a->nco_index;
  ctx->trace[TRN_TRACE_COH_ORIGIN] = a->coh_origin;

  trn_fe_nco_load(ctx, a->nco_index, a->cfo_freq);
  trn_pac_coh_start(ctx, a->coh_origin);
  trn_seq_cfo_done(ctx);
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
  int capture = 0;
  int k;

  a->x_i[slot] = (int16_t)x_i;
  a->x_q[slot] = (int16_t)x_q;
  if (n < period) return;

  /* Check for a carrier capture output */
  if (a->detected && !a->cfo_done) {
    int64_t offset = n - a->peak_index;
    if (offset >= 2 * period && offset % period == 0 &&
        offset / period <= a->symbols + 1)
      capture = (int)(offset / period);
  }

  if (!capture && !trn_pac_wants(ctx, n)) return;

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

  /* Accumulate the carrier products */
  if (capture) {
    int m;
    for (m = 0; m < 3; m++) {
      a->zq_i += (int64_t)quarter_i[m + 1] * quarter_i[m] +
                 (int64_t)quarter_q[m + 1] * quarter_q[m];
      a->zq_q += (int64_t)quarter_q[m + 1] * quarter_i[m] -
                 (int64_t)quarter_i[m + 1] * quarter_q[m];
    }
    if (capture >= 3) {
      a->zs_i += (int64_t)y_i * a->prev_y_i + (int64_t)y_q * a->prev_y_q;
      a->zs_q += (int64_t)y_q * a->prev_y_i - (int64_t)y_i * a->prev_y_q;
    }
    a->prev_y_i = y_i;
    a->prev_y_q = y_q;
    if (capture == a->symbols + 1) trn_acq_cfo_finish(ctx);
  }
}
