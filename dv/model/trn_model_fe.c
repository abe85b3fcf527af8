/* Trnava-UWB model front end */

#include <string.h>

#include "trn_model_int.h"

static const int trn_atan[15] = {8192, 4836, 2555, 1297, 651, 326, 163, 81,
                                 41,   20,   10,   5,    3,    1,   1};

static const int trn_ratio[7] = {8211, 10338, 13014, 16384, 20626, 25967, 32690};

static int trn_clamp_int(int value, int low, int high) {
  return value < low ? low : (value > high ? high : value);
}

/* Rotate one sample by minus the top 16 phase bits */
void trn_model_derotate(int gi, int gq, uint32_t phase, int *out_i,
                        int *out_q) {
  int theta = (int)((phase & 0xFFFFFFu) >> 8);
  int q = ((theta + 8192) & 0xFFFF) >> 14;
  int rho = (theta - q * 16384) & 0xFFFF;
  int64_t x;
  int64_t y;
  int64_t z;
  int64_t u;
  int64_t w;
  int i;

  if (rho >= 32768) rho -= 65536;
  switch (q) {
    case 0:
      u = gi;
      w = gq;
      break;
    case 1:
      u = gq;
      w = -gi;
      break;
    case 2:
      u = -gi;
      w = -gq;
      break;
    default:
      u = -gq;
      w = gi;
      break;
  }
  x = u * 64;
  y = w * 64;
  z = rho;

  /* Run twelve rotation iterations */
  for (i = 0; i < 12; i++) {
    int64_t xs = trn_asr(x, i);
    int64_t ys = trn_asr(y, i);
    if (z >= 0) {
      x = x + ys;
      y = y - xs;
      z = z - trn_atan[i];
    } else {
      x = x - ys;
      y = y + xs;
      z = z + trn_atan[i];
    }
  }

  *out_i = (int)trn_sat(trn_asr(x * 622 + 32768, 16), -127, 127);
  *out_q = (int)trn_sat(trn_asr(y * 622 + 32768, 16), -127, 127);
}

/* Angle of a tracking error vector in turns times 2^16 */
int trn_model_vector_angle(int32_t re, int32_t im) {
  int64_t x;
  int64_t y;
  int64_t z;
  int i;

  if (re < 0) {
    x = -(int64_t)re;
    y = -(int64_t)im;
    z = 32768;
  } else {
    x = re;
    y = im;
    z = 0;
  }
  for (i = 0; i < 15; i++) {
    int64_t xs = trn_asr(x, i);
    int64_t ys = trn_asr(y, i);
    if (y < 0) {
      x = x - ys;
      y = y + xs;
      z = z - trn_atan[i];
    } else {
      x = x + ys;
      y = y - xs;
      z = z + trn_atan[i];
    }
  }
  return (int)trn_sext((uint64_t)z, 16);
}

void trn_fe_arm(trn_ctx *ctx) {
  trn_fe_state *fe = &ctx->fe;
  const trn_cfg *c = &ctx->cfg;

  memset(fe, 0, sizeof(*fe));
  fe->gain = c->agc_init_gain;
  fe->gain_next = c->agc_init_gain;
  fe->gain_change_cycle = -1;
  fe->win_log2 = trn_clamp_int(c->agc_win_log2, 8, 12);

  /* Hold a window of at least one symbol */
  while (((int64_t)1 << fe->win_log2) < c->period) fe->win_log2++;
  fe->win_start = 0;
  fe->win_end = ((int64_t)1 << fe->win_log2) - 1;
  fe->freeze_index = INT64_MAX;
  fe->freq = c->nco_freq;
  fe->phase = 0;
  fe->load_pending = 0;
}

/* Put a scheduled gain code on rf_gain */
void trn_fe_cycle(trn_ctx *ctx, int64_t cycle) {
  trn_fe_state *fe = &ctx->fe;
  if (fe->gain_change_cycle >= 0 && cycle >= fe->gain_change_cycle) {
    fe->gain = fe->gain_pending;
    fe->gain_steps++;
    fe->gain_change_cycle = -1;
  }
}

/* Queue events from the units downstream */
void trn_fe_nco_load(trn_ctx *ctx, int64_t index, int32_t freq) {
  trn_fe_state *fe = &ctx->fe;
  fe->load_pending = 1;
  fe->load_index = index;
  fe->load_freq = (int32_t)trn_sext((uint64_t)freq, 24);
  fe->track_correction = 0;
}

void trn_fe_track(trn_ctx *ctx, int64_t index, int32_t re, int32_t im) {
  trn_fe_state *fe = &ctx->fe;
  const trn_cfg *c = &ctx->cfg;
  int theta;
  int kp;
  int ki;
  int64_t a;
  int64_t dp;
  int64_t df;
  int64_t corrected;
  int64_t dc;

  if (ctx->unit_mode) {
    ctx->unit.track_count++;
    ctx->unit.track_index = index;
    ctx->unit.track_re = re;
    ctx->unit.track_im = im;
    return;
  }
  if (!c->trk_en || (re == 0 && im == 0)) return;
  theta = trn_model_vector_angle(re, im);
  a = (int64_t)theta * 256;

  /* Step the gains down by gears of EVENTS events */
  if (c->trk_events == 0) {
    kp = c->trk_kp_shift;
    ki = c->trk_ki_shift;
  } else {
    int gear = fe->track_events / c->trk_events;
    kp = c->trk_kp_start + gear < c->trk_kp_shift ? c->trk_kp_start + gear
                                                   : c->trk_kp_shift;
    ki = c->trk_ki_start + 2 * gear < c->trk_ki_shift
             ? c->trk_ki_start + 2 * gear
             : c->trk_ki_shift;
  }
  dp = trn_asr(a, kp);
  df = trn_asr(a, ki);

  /* Limit the frequency correction since the load */
  corrected = trn_sat(fe->track_correction + df, -(int64_t)c->trk_limit,
                      c->trk_limit);
  dc = corrected - fe->track_correction;
  fe->track_correction = (int32_t)corrected;
  if (fe->track_events < 255) fe->track_events++;

  /* Drop a fifth waiting update from the NCO only */
  if (fe->track_count >= 4) return;
  fe->track_index[fe->track_count] = index;
  fe->track_dp[fe->track_count] = (int32_t)dp;
  fe->track_df[fe->track_count] = (int32_t)dc;
  fe->track_count++;
}

void trn_fe_freeze(trn_ctx *ctx, int64_t index) {
  trn_fe_state *fe = &ctx->fe;
  if (ctx->unit_mode) ctx->unit.freeze_index = index;
  if (fe->freeze_index == INT64_MAX) fe->freeze_index = index;
}

/* Follow the accumulator's pass starts for the drift events */
void trn_fe_coh_start(trn_ctx *ctx, int64_t origin) {
  trn_fe_state *fe = &ctx->fe;
  fe->pass_active = 1;
  fe->pass_start = origin;
  fe->pass_origin = origin;
  fe->slip_count = 0;
}

/* Take the first waiting slip of a pass boundary, as the accumulator does */
static int trn_fe_boundary_slip(trn_fe_state *fe, int64_t limit) {
  int late;
  int j;
  if (fe->slip_count == 0 || fe->slip_index[0] >= limit) return 0;
  late = fe->slip_late[0];
  for (j = 1; j < fe->slip_count; j++) {
    fe->slip_index[j - 1] = fe->slip_index[j];
    fe->slip_late[j - 1] = fe->slip_late[j];
  }
  fe->slip_count--;
  return late;
}

static void trn_fe_pass_events(trn_ctx *ctx, int64_t n) {
  trn_fe_state *fe = &ctx->fe;
  int64_t period = ctx->cfg.period;

  if (!fe->pass_active) return;

  /* Move to the next pass start once the pass has ended */
  if (n == fe->pass_start + period && n > fe->pass_origin) {
    fe->pass_start += period + trn_fe_boundary_slip(fe, fe->pass_start + period);
  }

  /* Send the fraction held just before the pass start */
  if (n == fe->pass_start) {
    int frac = (int)trn_sext((uint64_t)trn_asr(fe->drift, 26), 16);
    trn_pac_drift(ctx, n, frac);
    trn_sts_drift(ctx, n, frac);
  }
}

static void trn_fe_queue_slip(trn_fe_state *fe, int64_t index, int late) {
  if (!fe->pass_active || index < fe->pass_origin || fe->slip_count >= 8)
    return;
  fe->slip_index[fe->slip_count] = index;
  fe->slip_late[fe->slip_count] = late;
  fe->slip_count++;
}

/* Sample of a phase capture request, moved by the slips from its base on */
int64_t trn_model_mid_sample(int64_t request, const int64_t *slip_index,
                             const int *slip_late, int count) {
  int64_t x = request;
  int j;
  for (j = 0; j < count; j++) {
    if (slip_index[j] < request - 2048) continue;
    if (slip_late[j] && slip_index[j] <= x)
      x++;
    else if (!slip_late[j] && slip_index[j] < x)
      x--;
  }
  return x;
}

void trn_fe_mid_request(trn_ctx *ctx, int64_t index) {
  trn_fe_state *fe = &ctx->fe;
  fe->mid_pending = 1;
  fe->mid_index = index;
}

/* Keep the last slips for the phase capture */
static void trn_fe_note_slip(trn_fe_state *fe, int64_t index, int late) {
  if (fe->recent_slips == TRN_FE_RECENT_SLIPS) {
    memmove(fe->recent_slip_index, fe->recent_slip_index + 1,
            sizeof(fe->recent_slip_index[0]) * (TRN_FE_RECENT_SLIPS - 1));
    memmove(fe->recent_slip_late, fe->recent_slip_late + 1,
            sizeof(fe->recent_slip_late[0]) * (TRN_FE_RECENT_SLIPS - 1));
    fe->recent_slips--;
  }
  fe->recent_slip_index[fe->recent_slips] = index;
  fe->recent_slip_late[fe->recent_slips] = late;
  fe->recent_slips++;
}

/* Close an AGC window and decide the step */
static void trn_fe_window_end(trn_ctx *ctx, int64_t n) {
  trn_fe_state *fe = &ctx->fe;
  const trn_cfg *c = &ctx->cfg;
  int step = c->agc_step > 1 ? c->agc_step : 1;
  int64_t mean = fe->agc_sum >> fe->win_log2;
  int s = 0;
  int code;

  if (fe->agc_hits + fe->agc_clips > 0) fe->sat_windows++;
  if (fe->agc_hits + fe->agc_clips > c->agc_sat_max)
    s = -step;
  else if (mean > c->agc_target_hi)
    s = -step;
  else if (mean < c->agc_target_lo)
    s = step;
  code = trn_clamp_int(fe->gain_next + s, 0, 31);

  fe->agc_sum = 0;
  fe->agc_hits = 0;
  fe->agc_clips = 0;

  if (code != fe->gain_next && c->agc_en && n < fe->freeze_index) {
    int64_t cycle = n / 3 + TRN_AGC_LAT;
    int64_t tag = 3 * cycle + 3 * (int64_t)c->agc_settle;
    trn_pac_tag(ctx, tag, trn_ratio[code - fe->gain_next + 3]);
    trn_acq_tag(ctx, tag, trn_ratio[code - fe->gain_next + 3]);
    fe->gain_pending = code;
    fe->gain_next = code;
    fe->gain_change_cycle = cycle;
    fe->win_start = tag + 3 * (int64_t)c->agc_holdoff;
  } else {
    fe->win_start = n + 1;
  }
  fe->win_end = fe->win_start + ((int64_t)1 << fe->win_log2) - 1;
}

void trn_fe_sample(trn_ctx *ctx, int64_t n, int raw_i, int raw_q, int *out_i,
                   int *out_q) {
  trn_fe_state *fe = &ctx->fe;
  const trn_cfg *c = &ctx->cfg;
  int k = trn_clamp_int(c->dc_shift, 4, 11);
  int64_t d_i;
  int64_t d_q;
  int64_t v_i;
  int64_t v_q;
  int clipped;
  int g_i;
  int g_q;
  uint32_t phase;

  /* Remove DC */
  if (c->dc_en) {
    d_i = (int64_t)raw_i * 16 - trn_asr(fe->dc_i, 8);
    d_q = (int64_t)raw_q * 16 - trn_asr(fe->dc_q, 8);
    fe->dc_i = (int32_t)(fe->dc_i - trn_asr(fe->dc_i, k) +
                         ((int64_t)raw_i << (12 - k)));
    fe->dc_q = (int32_t)(fe->dc_q - trn_asr(fe->dc_q, k) +
                         ((int64_t)raw_q << (12 - k)));
  } else {
    d_i = (int64_t)raw_i * 16;
    d_q = (int64_t)raw_q * 16;
  }

  /* Apply the digital gain */
  v_i = trn_asr(d_i * c->dgain + 128, 8);
  v_q = trn_asr(d_q * c->dgain + 128, 8);
  clipped = v_i < -127 || v_i > 127 || v_q < -127 || v_q > 127;
  g_i = (int)trn_sat(v_i, -127, 127);
  g_q = (int)trn_sat(v_q, -127, 127);

  /* Count the AGC window */
  if (n >= fe->win_start) {
    fe->agc_sum += (raw_i < 0 ? -raw_i : raw_i) + (raw_q < 0 ? -raw_q : raw_q);
    if (raw_i == -32 || raw_i == 31 || raw_q == -32 || raw_q == 31)
      fe->agc_hits++;
    if (clipped) fe->agc_clips++;
    if (n == fe->win_end) trn_fe_window_end(ctx, n);
  }

  /* Apply NCO events of this sample */
  if (fe->load_pending && fe->load_index <= n) {
    fe->phase = 0;
    fe->freq = fe->load_freq;
    fe->load_pending = 0;
    fe->drift = 0;
    fe->drift_active = 1;
    fe->drift_start = 1;
  }
  while (fe->track_count > 0 && fe->track_index[0] <= n) {
    int j;
    fe->phase = (fe->phase + (uint32_t)fe->track_dp[0]) & 0xFFFFFFu;
    fe->freq = (int32_t)trn_sext((uint64_t)(fe->freq + fe->track_df[0]), 24);
    for (j = 1; j < fe->track_count; j++) {
      fe->track_index[j - 1] = fe->track_index[j];
      fe->track_dp[j - 1] = fe->track_dp[j];
      fe->track_df[j - 1] = fe->track_df[j];
    }
    fe->track_count--;
  }

  /* Derotate */
  phase = fe->phase;
  trn_model_derotate(g_i, g_q, phase, out_i, out_q);

  /* Accumulate drift and issue slips */
  trn_fe_pass_events(ctx, n);
  if (fe->drift_active && c->drift_en) {
    if (fe->drift_start) {
      fe->drift_start = 0;
    } else {
      fe->drift -= trn_sat((int64_t)fe->freq * c->drift_ratio,
                           -((int64_t)1 << 37), ((int64_t)1 << 37) - 1);
      if (fe->drift >= 3 * ((int64_t)1 << 38)) {
        fe->drift -= (int64_t)1 << 40;
        trn_pac_slip(ctx, n, 1);
        trn_fe_queue_slip(fe, n, 1);
        trn_fe_note_slip(fe, n, 1);
        trn_sts_slip(ctx, n, 1);
        trn_pld_slip(ctx, n, 1);
      } else if (fe->drift < -3 * ((int64_t)1 << 38)) {
        fe->drift += (int64_t)1 << 40;
        trn_pac_slip(ctx, n, 0);
        trn_fe_queue_slip(fe, n, 0);
        trn_fe_note_slip(fe, n, 0);
        trn_sts_slip(ctx, n, 0);
        trn_pld_slip(ctx, n, 0);
      }
    }
  } else if (fe->drift_active) {
    fe->drift_start = 0;
  }

  /* Capture the phase of the requested sample, after a slip of this sample
     has moved it */
  if (fe->mid_pending) {
    int64_t x = trn_model_mid_sample(fe->mid_index, fe->recent_slip_index,
                                     fe->recent_slip_late, fe->recent_slips);
    if (n >= x) {
      fe->mid_pending = 0;
      fe->mid_sample = x;
      if (n == x) {
        fe->mid_valid = 1;
        fe->mid_phase = (int)((phase & 0xFFFFFFu) >> 8);
      }
    }
  }

  fe->freq_of_sample = fe->freq;
  fe->phase = (fe->phase + (uint32_t)fe->freq) & 0xFFFFFFu;
}

/* Frequency word once every waiting update has been applied */
int32_t trn_fe_final_freq(trn_ctx *ctx) {
  const trn_fe_state *fe = &ctx->fe;
  int64_t freq = fe->freq;
  int j;
  if (fe->load_pending) freq = fe->load_freq;
  for (j = 0; j < fe->track_count; j++) freq += fe->track_df[j];
  return (int32_t)trn_sext((uint64_t)freq, 24);
}
