/* Trnava-UWB model frame flow */

#include <stdlib.h>
#include <string.h>

#include "trn_model_int.h"

/* Register reset values */
static const struct {
  uint32_t addr;
  uint32_t value;
} trn_reset_values[] = {
    {0x000, 0x544E5201}, {0x014, 0x0008007F}, {0x040, 0x000000A1},
    {0x044, 0x00000040}, {0x048, 0x001001A0}, {0x04C, 0x0010180C},
    {0x050, 0x00100190}, {0x058, 0x00010E21}, {0x05C, 0x00002000},
    {0x060, 0x0008105A}, {0x064, 0x00000100}, {0x06C, 0x00004081},
    {0x070, 0x0000202C}, {0x074, 0x00809080}, {0x078, 0x00404040},
    {0x07C, 0x00060100}, {0x084, 0x008003E0}, {0x088, 0x00300080},
    {0x08C, 0x00000600}, {0x0B4, 0x00000001}, {0x0B8, 0x00030D01},
    {0x0BC, 0x00000800}, {0x0D4, 0x00000031}, {0x0E0, 0x00000010}};

static int trn_ternary(uint32_t bits) {
  if (bits == 1u) return 1;
  if (bits == 3u) return -1;
  return 0;
}

trn_ctx *trn_new(void) {
  size_t k;
  trn_ctx *ctx = (trn_ctx *)calloc(1, sizeof(trn_ctx));
  if (!ctx) return NULL;
  for (k = 0; k < sizeof(trn_reset_values) / sizeof(trn_reset_values[0]); k++)
    ctx->regs[trn_reset_values[k].addr >> 2] = trn_reset_values[k].value;
  ctx->fe.gain = (int)trn_field(ctx->regs[TRN_REG_AGC_CFG >> 2], 16, 5);
  ctx->debug = getenv("TRN_MODEL_DEBUG") != NULL;
  return ctx;
}

void trn_free(trn_ctx *ctx) { free(ctx); }

void trn_set_reg(trn_ctx *ctx, uint32_t addr, uint32_t value) {
  uint32_t word = (addr >> 2) & (TRN_REG_WORDS - 1);
  if (addr >= 4u * TRN_REG_WORDS) return;

  /* Decode commands */
  if (addr == TRN_REG_CTRL) {
    if ((value & 2u) && ctx->armed && !ctx->finished)
      trn_seq_finish(ctx, TRN_ERR_ABORTED);
    if (value & 4u) ctx->cir_held = 0;
    ctx->regs[word] = value & 0x300u;
    return;
  }
  if (addr == TRN_REG_STS_COMMIT) {
    if (value & 1u) trn_sts_commit(ctx);
    return;
  }
  ctx->regs[word] = value;
}

uint32_t trn_get_reg(trn_ctx *ctx, uint32_t addr) {
  if (addr >= 4u * TRN_REG_WORDS) return 0;
  return ctx->regs[(addr >> 2) & (TRN_REG_WORDS - 1)];
}

/* Latch configuration at arm */
static void trn_latch(trn_ctx *ctx) {
  trn_cfg *c = &ctx->cfg;
  const uint32_t *r = ctx->regs;
  uint32_t frame = r[TRN_REG_FRAME >> 2];
  int j;

  memset(c, 0, sizeof(*c));
  c->length = (int)trn_field(frame, 0, 7);
  c->s16 = (int)trn_field(frame, 8, 1);
  c->spread = c->s16 ? 16 : 4;
  c->period = 2 * c->length * c->spread;

  /* Keep unsupported frame settings inside the model arrays */
  if (c->period < 8) c->period = 8;
  if (c->period > TRN_P_MAX) c->period = TRN_P_MAX;
  c->sfd16 = (int)trn_field(frame, 9, 1);
  c->sfd_count = c->sfd16 ? 16 : 8;
  c->sts_blocks = (int)trn_field(frame, 16, 6);
  c->pld_en = (int)trn_field(frame, 24, 1);
  c->pld_burst = (int)trn_field(frame, 25, 3);
  for (j = 0; j < TRN_L_MAX; j++)
    c->code[j] = trn_ternary(
        trn_field(r[(TRN_REG_CODE0 >> 2) + j / 16], 2 * (j % 16), 2));
  for (j = 0; j < 16; j++)
    c->sfd_pattern[j] =
        trn_ternary(trn_field(r[TRN_REG_SFD_PATTERN >> 2], 2 * j, 2));

  c->dc_en = (int)trn_field(r[TRN_REG_FE_DC >> 2], 0, 1);
  c->dc_shift = (int)trn_field(r[TRN_REG_FE_DC >> 2], 4, 4);
  c->dgain = (int)trn_field(r[TRN_REG_FE_GAIN >> 2], 0, 8);

  c->agc_en = (int)trn_field(r[TRN_REG_AGC_CFG >> 2], 0, 1);
  c->agc_win_log2 = (int)trn_field(r[TRN_REG_AGC_CFG >> 2], 4, 4);
  c->agc_step = (int)trn_field(r[TRN_REG_AGC_CFG >> 2], 8, 2);
  c->agc_init_gain = (int)trn_field(r[TRN_REG_AGC_CFG >> 2], 16, 5);
  c->agc_target_lo = (int)trn_field(r[TRN_REG_AGC_TARGET >> 2], 0, 8);
  c->agc_target_hi = (int)trn_field(r[TRN_REG_AGC_TARGET >> 2], 8, 8);
  c->agc_sat_max = (int)trn_field(r[TRN_REG_AGC_TARGET >> 2], 16, 12);
  c->agc_holdoff = (int)trn_field(r[TRN_REG_AGC_TIMING >> 2], 0, 16);
  c->agc_settle = (int)trn_field(r[TRN_REG_AGC_TIMING >> 2], 16, 8);

  c->nco_freq = (int32_t)trn_sext(r[TRN_REG_NCO_FREQ >> 2], 24);
  c->trk_en = (int)trn_field(r[TRN_REG_TRK_CFG >> 2], 0, 1);
  c->trk_kp_shift = (int)trn_field(r[TRN_REG_TRK_CFG >> 2], 4, 4);
  c->trk_ki_shift = (int)trn_field(r[TRN_REG_TRK_CFG >> 2], 8, 5);
  c->drift_en = (int)trn_field(r[TRN_REG_TRK_CFG >> 2], 16, 1);
  c->drift_ratio = (int)trn_field(r[TRN_REG_DRIFT_RATIO >> 2], 0, 16);
  c->trk_kp_start = (int)trn_field(r[TRN_REG_TRK_STEP >> 2], 0, 4);
  c->trk_ki_start = (int)trn_field(r[TRN_REG_TRK_STEP >> 2], 8, 5);
  c->trk_events = (int)trn_field(r[TRN_REG_TRK_STEP >> 2], 16, 4);
  c->trk_limit = (int)trn_field(r[TRN_REG_TRK_LIMIT >> 2], 0, 16);

  c->acq_mag_shift = (int)trn_field(r[TRN_REG_ACQ_CFG >> 2], 0, 4);
  c->acq_leak_shift = (int)trn_field(r[TRN_REG_ACQ_CFG >> 2], 4, 3);
  c->acq_confirm = (int)trn_field(r[TRN_REG_ACQ_CFG >> 2], 12, 3);
  c->acq_cfo_symbols = (int)trn_field(r[TRN_REG_ACQ_CFG >> 2], 16, 4);
  c->acq_thr = (int)trn_field(r[TRN_REG_ACQ_THRESH >> 2], 0, 12);
  c->acq_timeout = trn_field(r[TRN_REG_ACQ_TIMEOUT >> 2], 0, 24);
  c->recip_p = (int)trn_field(r[TRN_REG_RECIP_P >> 2], 0, 18);

  c->sfd_timeout = (int)trn_field(r[TRN_REG_SFD_CFG >> 2], 0, 12);
  c->sfd_mismatch_max = (int)trn_field(r[TRN_REG_SFD_CFG >> 2], 12, 4);
  c->sfd_plus = (int)trn_field(r[TRN_REG_SFD_THRESH >> 2], 0, 8);
  c->sfd_corr = (int)trn_field(r[TRN_REG_SFD_THRESH >> 2], 8, 8);
  c->sfd_false = (int)trn_field(r[TRN_REG_SFD_THRESH >> 2], 16, 8);

  c->fp_noise_mult = (int)trn_field(r[TRN_REG_FP_CFG >> 2], 0, 8);
  c->fp_peak_frac = (int)trn_field(r[TRN_REG_FP_CFG >> 2], 8, 8);
  c->fp_back = (int)trn_field(r[TRN_REG_FP_CFG >> 2], 16, 10);
  c->fp_noise_offset = (int)trn_field(r[TRN_REG_FP_NOISE >> 2], 0, 10);
  c->fp_noise_log2 = (int)trn_field(r[TRN_REG_FP_NOISE >> 2], 16, 4);
  c->ant_delay = (int32_t)trn_sext(r[TRN_REG_ANT_DELAY >> 2], 16);
  c->fp_pnr_min = (int)trn_field(r[TRN_REG_FP_QUALITY >> 2], 0, 16);

  c->auto_rearm = (int)trn_field(r[TRN_REG_CTRL >> 2], 8, 1);
  c->cir_hold = (int)trn_field(r[TRN_REG_CTRL >> 2], 9, 1);
}

void trn_arm(trn_ctx *ctx, uint64_t time0) {
  ctx->attempt_number = ctx->attempts & 0xFFu;
  ctx->attempts++;

  trn_latch(ctx);
  ctx->armed = 1;
  ctx->finished = 0;
  ctx->state = TRN_ST_SEARCH;
  ctx->outcome = TRN_OK;
  ctx->time0 = time0 & 0xFFFFFFFFFFull;
  ctx->cycle = 0;
  ctx->index = 0;
  ctx->sync_seen = 0;
  ctx->started = 0;
  memset(ctx->report, 0, sizeof(ctx->report));
  memset(ctx->trace, 0, sizeof(ctx->trace));
  memset(&ctx->fpt, 0, sizeof(ctx->fpt));

  trn_fe_arm(ctx);
  trn_acq_arm(ctx);
  trn_pac_arm(ctx);
  trn_sts_arm(ctx);
  trn_pld_arm(ctx);
}

uint64_t trn_time_of(trn_ctx *ctx, int64_t n) {
  return ctx->times[n & (TRN_TIME_RING - 1)];
}

int trn_push(trn_ctx *ctx, int i0, int q0, int i1, int q1, int i2, int q2,
             int sync, uint64_t time) {
  int raw_i[TRN_LANES];
  int raw_q[TRN_LANES];
  int lane;

  if (!ctx->armed || ctx->finished) return ctx->armed ? 1 : 0;

  raw_i[0] = (int)trn_sext((uint64_t)i0, 6);
  raw_q[0] = (int)trn_sext((uint64_t)q0, 6);
  raw_i[1] = (int)trn_sext((uint64_t)i1, 6);
  raw_q[1] = (int)trn_sext((uint64_t)q1, 6);
  raw_i[2] = (int)trn_sext((uint64_t)i2, 6);
  raw_q[2] = (int)trn_sext((uint64_t)q2, 6);
  if (sync) ctx->sync_seen = 1;
  ctx->started = 1;

  trn_fe_cycle(ctx, ctx->cycle);

  /* Run every sample of the cycle through the chain */
  for (lane = 0; lane < TRN_LANES && !ctx->finished; lane++) {
    int64_t n = ctx->index;
    int out_i;
    int out_q;
    ctx->times[n & (TRN_TIME_RING - 1)] =
        (time + 64u * (uint64_t)lane) & 0xFFFFFFFFFFull;
    trn_fe_sample(ctx, n, raw_i[lane], raw_q[lane], &out_i, &out_q);
    trn_sts_sample(ctx, n, out_i, out_q);
    trn_pld_sample(ctx, n, out_i, out_q);
    trn_acq_sample(ctx, n, out_i, out_q);
    ctx->index++;
  }
  /* Acquisition timeout, counted from the seq_start cycle and deferred
     while a candidate is under test */
  if (!ctx->finished && ctx->state == TRN_ST_SEARCH && ctx->cfg.acq_timeout &&
      ctx->cycle + TRN_ARM_LAT - 1 >= (int64_t)ctx->cfg.acq_timeout * 256) {
    int restart;
    int testing = trn_acq_testing(ctx, ctx->cycle, &restart);
    if (!testing || restart) trn_seq_finish(ctx, TRN_ERR_ACQ_TIMEOUT);
  }

  /* Send the detection events after the timeout, which wins a tie */
  if (!ctx->finished) trn_acq_cycle(ctx, ctx->cycle);

  ctx->cycle++;
  ctx->trace[TRN_TRACE_SAMPLES] = ctx->index;

  return ctx->finished ? 1 : 0;
}

int trn_done(trn_ctx *ctx) { return ctx->armed && ctx->finished; }

uint32_t trn_report_word(trn_ctx *ctx, int k) {
  if (k < 0 || k >= TRN_REPORT_WORDS) return 0;
  return ctx->report[k];
}

int trn_cir_i(trn_ctx *ctx, int tap) {
  if (tap < 0 || tap >= TRN_P_MAX) return 0;
  return ctx->out_cir_i[tap];
}

int trn_cir_q(trn_ctx *ctx, int tap) {
  if (tap < 0 || tap >= TRN_P_MAX) return 0;
  return ctx->out_cir_q[tap];
}

int trn_rf_gain(trn_ctx *ctx) { return ctx->fe.gain; }

int64_t trn_trace(trn_ctx *ctx, int item) {
  if (item < 0 || item >= TRN_TRACE_ITEMS) return 0;
  if (item == TRN_TRACE_STATE) return ctx->state;
  return ctx->trace[item];
}
