/* Trnava-UWB model acquisition */

#include <string.h>

#include "trn_model_int.h"

static const int trn_acq_atan[15] = {8192, 4836, 2555, 1297, 651, 326, 163, 81,
                                     41,   20,   10,   5,    3,    1,   1};

/* Small unsigned integers for the exact rho table */
#define TRN_BIG_WORDS 10

typedef struct {
  uint32_t w[TRN_BIG_WORDS];
} trn_big;

static void trn_big_set(trn_big *a, uint32_t value) {
  memset(a, 0, sizeof(*a));
  a->w[0] = value;
}

static void trn_big_mul(trn_big *a, uint32_t factor) {
  uint64_t carry = 0;
  int i;
  for (i = 0; i < TRN_BIG_WORDS; i++) {
    uint64_t v = (uint64_t)a->w[i] * factor + carry;
    a->w[i] = (uint32_t)v;
    carry = v >> 32;
  }
}

static void trn_big_add(trn_big *a, const trn_big *b) {
  uint64_t carry = 0;
  int i;
  for (i = 0; i < TRN_BIG_WORDS; i++) {
    uint64_t v = (uint64_t)a->w[i] + b->w[i] + carry;
    a->w[i] = (uint32_t)v;
    carry = v >> 32;
  }
}

static void trn_big_sub(trn_big *a, const trn_big *b) {
  int64_t borrow = 0;
  int i;
  for (i = 0; i < TRN_BIG_WORDS; i++) {
    int64_t v = (int64_t)a->w[i] - b->w[i] - borrow;
    borrow = v < 0 ? 1 : 0;
    a->w[i] = (uint32_t)(v + (borrow ? ((int64_t)1 << 32) : 0));
  }
}

static int trn_big_cmp(const trn_big *a, const trn_big *b) {
  int i;
  for (i = TRN_BIG_WORDS - 1; i >= 0; i--) {
    if (a->w[i] != b->w[i]) return a->w[i] < b->w[i] ? -1 : 1;
  }
  return 0;
}

/* Growth correction of the leaky sums, 10 fraction bits */
int trn_model_rho(int k, int n) {
  trn_big num;
  trn_big den;
  trn_big power_d;
  trn_big power_b;
  trn_big lhs;
  trn_big rhs;
  uint32_t dd = 1u << k;
  uint32_t bb = dd - 1u;
  int i;
  int r;

  if (n > 32) return 1024;

  /* num = D^n - B^n, den = D * (D^(n-1) - B^(n-1)) */
  trn_big_set(&power_d, 1);
  trn_big_set(&power_b, 1);
  for (i = 0; i < n - 1; i++) {
    trn_big_mul(&power_d, dd);
    trn_big_mul(&power_b, bb);
  }
  den = power_d;
  trn_big_sub(&den, &power_b);
  trn_big_mul(&den, dd);
  trn_big_mul(&power_d, dd);
  trn_big_mul(&power_b, bb);
  num = power_d;
  trn_big_sub(&num, &power_b);

  /* Largest r with 2 * den * r <= 2048 * num + den */
  rhs = num;
  trn_big_mul(&rhs, 2048);
  trn_big_add(&rhs, &den);
  r = 0;
  for (i = 13; i >= 0; i--) {
    int trial = r | (1 << i);
    lhs = den;
    trn_big_mul(&lhs, 2u * (uint32_t)trial);
    if (trn_big_cmp(&lhs, &rhs) <= 0) r = trial;
  }
  return r;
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
  a->window = c->acq_win + 1;
  a->leak = c->acq_leak_shift ? c->acq_leak_shift : 1;
  a->symbols = c->acq_cfo_symbols ? c->acq_cfo_symbols : 1;
  a->taps = 0;
  for (j = 0; j < c->length && j < TRN_L_MAX; j++) {
    if (!c->code[j]) continue;
    a->tap_delay[a->taps] = 2 * c->spread * (c->length - 1 - j);
    a->tap_sign[a->taps] = c->code[j];
    a->tap_quarter[a->taps] = trn_quarter(j, c->length);
    a->taps++;
  }
  for (j = 0; j < 33; j++) a->rho[j] = trn_model_rho(a->leak, j);
}

/* Take one returned search sum */
void trn_acq_search_result(trn_ctx *ctx, int64_t n, int position,
                           uint32_t sum) {
  trn_acq_state *a = &ctx->acq;
  const trn_cfg *c = &ctx->cfg;
  int period = c->period;
  uint64_t window;
  int i;

  if (ctx->unit_mode) {
    ctx->unit.last_sum = sum;
    ctx->unit.last_position = position;
    return;
  }
  if (a->detected) return;

  /* Slide the window sum */
  for (i = 7; i > 0; i--) a->window_ring[i] = a->window_ring[i - 1];
  a->window_ring[0] = sum;
  window = 0;
  for (i = 0; i < a->window; i++) window += a->window_ring[i];

  if (!a->pass_open) {
    a->pass_open = 1;
    a->pass_max_valid = 0;
    a->pass_max = 0;
    a->pass_sum = 0;
  }
  a->pass_sum += sum;
  if (a->pass_max_valid == 0 || window > a->pass_max) {
    int oldest = 0;
    a->pass_max_valid = 1;
    a->pass_max = window;
    a->pass_max_position = position;
    a->pass_max_index = n;

    /* Pick the largest single sum of the window, the oldest on a tie */
    for (i = 1; i < a->window; i++)
      if (a->window_ring[i] >= a->window_ring[oldest]) oldest = i;
    a->pass_max_offset = oldest;
  }
  if (position != period - 1) return;

  /* End of a search pass */
  a->pass_open = 0;
  a->search_pass++;
  {
    int pass = a->search_pass;
    int crosses = 0;
    if (pass >= 2) {
      uint64_t rho = (uint64_t)(pass > 32 ? 1024 : a->rho[pass]);
      uint64_t mean = (a->prev_sum * (uint64_t)c->recip_p) >> 24;
      uint64_t m = mean < TRN_ACQ_MEAN_FLOOR ? TRN_ACQ_MEAN_FLOOR : mean;
      uint64_t g = (uint64_t)c->acq_thr * (uint64_t)a->window * rho;
      uint64_t t = (m * g) >> 18;
      a->threshold = t;
      crosses = a->pass_max > t;
    }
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
    a->prev_sum = a->pass_sum;
    if (a->confirm >= c->acq_confirm + 1) {
      a->detected = 1;
      a->peak_index = a->pass_max_index - a->pass_max_offset;
      a->detect_index = n;
      ctx->trace[TRN_TRACE_DETECT_INDEX] = n;
      ctx->trace[TRN_TRACE_PEAK_INDEX] = a->peak_index;
      ctx->trace[TRN_TRACE_SEARCH_PASSES] = pass;
      trn_seq_detect(ctx);
    }
  }
}

/* Finish the carrier estimate and start coherent accumulation */
static void trn_acq_cfo_finish(trn_ctx *ctx) {
  trn_acq_state *a = &ctx->acq;
  const trn_cfg *c = &ctx->cfg;
  int64_t period = c->period;
  int64_t f;
  int64_t origin;
  int64_t m;

  if (a->symbols == 1) {
    int theta_q = trn_model_acq_angle(a->zq_i, a->zq_q);
    f = trn_asr(4 * (int64_t)theta_q * c->recip_p, 16);
  } else {
    int64_t unwrapped = 0;
    int lag;
    int lag_log2 = 0;

    /* Unwrap each lag with the estimate of the lag before it */
    for (lag = 1; lag <= a->symbols - 1 && lag <= 8; lag *= 2) {
      int64_t z_i = 0;
      int64_t z_q = 0;
      int64_t theta;
      int i;
      for (i = 2 + lag; i <= a->symbols + 1; i++) {
        z_i += (int64_t)a->cap_i[i] * a->cap_i[i - lag] +
               (int64_t)a->cap_q[i] * a->cap_q[i - lag];
        z_q += (int64_t)a->cap_q[i] * a->cap_i[i - lag] -
               (int64_t)a->cap_i[i] * a->cap_q[i - lag];
      }
      theta = trn_model_acq_angle(z_i, z_q);
      if (lag == 1) {
        unwrapped = theta;
      } else {
        int64_t e = 2 * unwrapped - theta;
        unwrapped = theta + trn_asr(e + 32768, 16) * 65536;
        lag_log2++;
      }
    }
    f = trn_asr(unwrapped * c->recip_p, 16 + lag_log2);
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
  trn_sts_coh_start(ctx);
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
  power = (int64_t)y_i * y_i + (int64_t)y_q * y_q;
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
    a->cap_i[capture] = y_i;
    a->cap_q[capture] = y_q;
    if (capture == a->symbols + 1) trn_acq_cfo_finish(ctx);
  }
}
