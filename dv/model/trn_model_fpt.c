/* Trnava-UWB model first path and timestamp */

#include "trn_model_int.h"

/* Fold into the first octant and take four vectoring steps */
int64_t trn_model_fpt_magnitude(int32_t tap_i, int32_t tap_q) {
  int64_t a = trn_abs64(tap_i);
  int64_t b = trn_abs64(tap_q);
  int64_t x = 1024 * (a > b ? a : b);
  int64_t y = 1024 * (a > b ? b : a);
  int k;
  for (k = 1; k <= 4; k++) {
    int64_t x_next = y >= 0 ? x + trn_asr(y, k) : x - trn_asr(y, k);
    y = y >= 0 ? y - trn_asr(x, k) : y + trn_asr(x, k);
    x = x_next;
  }
  return x;
}

static int64_t trn_fpt_mag(const int32_t *cir_i, const int32_t *cir_q,
                           int period, int64_t tap) {
  int64_t t = tap % period;
  if (t < 0) t += period;
  return trn_model_fpt_magnitude(cir_i[t], cir_q[t]);
}

void trn_model_first_path(const int32_t *cir_i, const int32_t *cir_q,
                          int period, int s16, int noise_mult, int peak_frac,
                          int back, int noise_offset, int noise_log2,
                          int32_t ant_delay, uint64_t sfd_time, int symbols,
                          int slip_pending, trn_fpt_state *out) {
  int spread = s16 ? 16 : 4;
  int p = period < 8 ? 8 : (period > TRN_P_MAX ? TRN_P_MAX : period);
  int b_window = back < p - 1 ? back : p - 1;
  int g = noise_log2 < 10 ? noise_log2 : 10;
  int64_t w = (int64_t)1 << g;
  int64_t peak_m = -1;
  int64_t pk = 0;
  int64_t origin;
  int64_t nsum = 0;
  int64_t tn;
  int64_t tp;
  int64_t edge;
  int64_t first;
  int64_t t;
  int64_t a;
  int64_t b;
  int64_t c;
  int64_t d;
  int64_t frac;
  int64_t fp;
  int64_t ts;

  /* Find the peak, earliest on a tie */
  for (t = 0; t < p; t++) {
    int64_t m = trn_fpt_mag(cir_i, cir_q, p, t);
    if (m > peak_m) {
      peak_m = m;
      pk = t;
    }
  }

  /* Sum the noise window */
  origin = (pk + noise_offset) % p;
  for (t = 0; t < w; t++) nsum += trn_fpt_mag(cir_i, cir_q, p, origin + t);

  /* Form both thresholds */
  tn = trn_asr((int64_t)noise_mult * nsum, g + 4);
  if (tn > ((int64_t)1 << 38) - 1) tn = ((int64_t)1 << 38) - 1;
  tp = trn_asr((int64_t)peak_frac * peak_m, 8);

  /* Search the leading edge back from the peak */
  edge = pk;
  for (t = pk - b_window; t < pk; t++) {
    int64_t m = trn_fpt_mag(cir_i, cir_q, p, t);
    if (m > tn && m > tp) {
      edge = t;
      break;
    }
  }

  /* Walk forward to the first local maximum */
  first = edge;
  while (first < pk && trn_fpt_mag(cir_i, cir_q, p, first) <
                           trn_fpt_mag(cir_i, cir_q, p, first + 1))
    first++;

  /* Interpolate the lobe */
  a = trn_fpt_mag(cir_i, cir_q, p, first - 1);
  b = trn_fpt_mag(cir_i, cir_q, p, first);
  c = trn_fpt_mag(cir_i, cir_q, p, first + 1);
  d = 2 * b - a - c;
  if (d <= 0) {
    frac = 0;
  } else {
    int64_t q = (64 * trn_abs64(c - a) + d) / (2 * d);
    if (q > 32) q = 32;
    frac = c >= a ? q : -q;
  }

  /* Form the results */
  fp = (64 * first + frac) % (64 * (int64_t)p);
  if (fp < 0) fp += 64 * (int64_t)p;
  ts = (int64_t)sfd_time + 64 * (first + slip_pending) + frac +
       128 * (int64_t)(spread + 512) + ant_delay;
  out->done = 1;
  out->ts = (uint64_t)ts & 0xFFFFFFFFFFull;
  out->fp = (int)fp;
  if (nsum == 0) {
    out->pnr = 65535;
  } else {
    int64_t pnr = (peak_m << (g + 8)) / nsum;
    out->pnr = (int)(pnr > 65535 ? 65535 : pnr);
  }
  if (symbols == 0) {
    out->amp = 65535;
  } else {
    int64_t amp = b / (1024 * (int64_t)symbols);
    out->amp = (int)(amp > 65535 ? 65535 : amp);
  }
  t = first % p;
  if (t < 0) t += p;
  out->tap_i = cir_i[t];
  out->tap_q = cir_q[t];
  out->peak = (int)pk;
  out->nsum = nsum;
  out->edge = edge;
  out->first = first;
  out->frac = (int)frac;
}

/* Drift inside the accumulation, in time base units */
int trn_fpt_drift(int ref, uint32_t sum, int symbols) {
  int64_t v;
  int64_t u;
  int64_t q;
  if (symbols == 0) return 0;
  v = 64 * ((int64_t)symbols * ref - (int64_t)(int32_t)sum);
  u = (int64_t)symbols << 14;
  q = (2 * trn_abs64(v) + u) / (2 * u);
  if (q > 32767) q = 32767;
  return (int)(v >= 0 ? q : -q);
}

void trn_fpt_run(trn_ctx *ctx) {
  const trn_cfg *c = &ctx->cfg;
  trn_model_first_path(ctx->pac.cir_i, ctx->pac.cir_q, c->period, c->s16,
                       c->fp_noise_mult, c->fp_peak_frac, c->fp_back,
                       c->fp_noise_offset, c->fp_noise_log2, c->ant_delay,
                       ctx->pac.sfd_time, ctx->pac.done_symbols,
                       ctx->pac.done_slip_pending, &ctx->fpt);

  /* Move the timestamp from the mean drift of the passes to the SFD pass */
  ctx->fpt.drift = trn_fpt_drift(ctx->pac.drift_ref, ctx->pac.drift_sum,
                                 ctx->pac.done_symbols);
  ctx->fpt.ts = (ctx->fpt.ts + (uint64_t)(int64_t)ctx->fpt.drift) &
                0xFFFFFFFFFFull;
  ctx->fpt.mid_phase = ctx->fe.mid_valid ? ctx->fe.mid_phase : 0;

  /* Reject a CIR whose peak-to-noise ratio is too low */
  if (c->fp_pnr_min != 0 && ctx->fpt.pnr < c->fp_pnr_min) {
    ctx->fpt.done = 0;
    ctx->fpt.error = TRN_ERR_PRE_QUALITY;
  }
}

int64_t trn_fpt_query(trn_ctx *ctx, int item) {
  switch (item) {
    case TRN_FPT_SFD_TIME:
      return (int64_t)ctx->pac.sfd_time;
    case TRN_FPT_SLIP_PENDING:
      return ctx->pac.done_slip_pending;
    case TRN_FPT_SYMBOLS:
      return ctx->pac.done_symbols;
    case TRN_FPT_PEAK:
      return ctx->fpt.peak;
    case TRN_FPT_NSUM:
      return ctx->fpt.nsum;
    case TRN_FPT_EDGE:
      return ctx->fpt.edge;
    case TRN_FPT_FIRST:
      return ctx->fpt.first;
    case TRN_FPT_FRAC:
      return ctx->fpt.frac;
    case TRN_FPT_DRIFT:
      return ctx->fpt.drift;
    default:
      return 0;
  }
}
