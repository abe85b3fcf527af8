/* Trnava-UWB model sequencer and report */

#include <string.h>

#include "trn_model_int.h"

static void trn_seq_sts_outcome(trn_ctx *ctx);

/* End the attempt with one outcome */
void trn_seq_finish(trn_ctx *ctx, int outcome) {
  if (ctx->unit_mode) {
    if (!ctx->unit.error) ctx->unit.error = outcome;
    return;
  }
  if (ctx->finished) return;
  ctx->outcome = outcome;
  ctx->finished = 1;
  trn_sts_stop(ctx);
  trn_pld_stop(ctx);
  ctx->end_state = ctx->state;
  ctx->trace[TRN_TRACE_GAIN_STEPS] = ctx->fe.gain_steps;
  ctx->trace[TRN_TRACE_FREQ] = trn_fe_final_freq(ctx);
  ctx->trace[TRN_TRACE_SLIPS] = ctx->pac.slips;
  trn_seq_build_report(ctx);
  if (ctx->pac.done && (ctx->regs[TRN_REG_CTRL >> 2] & 0x200u))
    ctx->cir_held = 1;
  ctx->state = TRN_ST_IDLE;
}

void trn_seq_build_report(trn_ctx *ctx) {
  uint32_t *w = ctx->report;
  const trn_fpt_state *f = &ctx->fpt;
  int steps = ctx->fe.gain_steps > 255 ? 255 : ctx->fe.gain_steps;
  int tap;

  memset(w, 0, sizeof(ctx->report));

  /* Header and flags */
  int ok = ctx->outcome == TRN_OK && f->done;
  int filled = f->done && (ctx->outcome == TRN_OK ||
                           ctx->outcome == TRN_ERR_STS_QUALITY ||
                           ctx->outcome == TRN_ERR_PATH_MISMATCH ||
                           ctx->outcome == TRN_ERR_LENGTH ||
                           ctx->outcome == TRN_ERR_CRC);
  const trn_fpt_state *s = &ctx->sts.first;
  int started = ctx->started;

  w[0] = (0xA5u << 24) | ((ctx->attempt_number & 0xFFu) << 8) |
         ((uint32_t)(ctx->end_state & 0xF) << 4) |
         (uint32_t)(ctx->outcome & 0xF);
  w[1] = (ok && !ctx->sync_seen ? 5u : 0u) | (ctx->pac.saturated ? 2u : 0u) |
         (ctx->sync_seen && started ? 8u : 0u) | ((uint32_t)steps << 8) |
         (((uint32_t)ctx->pac.slips & 0xFFu) << 24);

  /* Arm time and fields captured at the CIR done event */
  if (started) {
    w[2] = (uint32_t)(ctx->time0 & 0xFFFFFFFFu);
    w[3] = (uint32_t)((ctx->time0 >> 32) & 0xFFu);
  }
  if (ctx->acq.cfo_done) w[3] |= ((uint32_t)ctx->acq.cfo_freq & 0xFFFFFFu) << 8;
  if (ctx->pac.done) {
    w[5] |= (uint32_t)(ctx->pac.done_peak_tap & 0x3FF) << 16;
    w[9] |= (uint32_t)(ctx->pac.done_symbols & 0xFFFF) << 16;
  }

  /* Preamble first path */
  if (filled) {
    w[4] = (uint32_t)(f->ts & 0xFFFFFFFFu);
    w[5] |= (uint32_t)((f->ts >> 32) & 0xFFu);
    w[6] = ((uint32_t)f->fp & 0xFFFFu) | ((uint32_t)f->pnr << 16);
    w[7] = (uint32_t)f->tap_i;
    w[8] = (uint32_t)f->tap_q;
    w[9] |= (uint32_t)f->amp & 0xFFFFu;
  }

  /* STS first path */
  if (filled && s->done) {
    w[10] = (uint32_t)(s->ts & 0xFFFFFFFFu);
    w[11] = (uint32_t)((s->ts >> 32) & 0xFFu) | ((uint32_t)s->fp << 16);
    w[12] = (uint32_t)s->tap_i;
    w[13] = (uint32_t)s->tap_q;
    w[14] = ((uint32_t)s->pnr << 16) |
            (ctx->fe.mid_valid ? ((uint32_t)ctx->fe.mid_phase & 0xFFFFu) : 0u);
    w[15] = (uint32_t)s->amp & 0xFFFFu;
  }
  /* Show how far a rejected CIR was below the quality limit */
  if (ctx->outcome == TRN_ERR_PRE_QUALITY)
    w[6] = (uint32_t)f->pnr << 16;

  /* Payload length and the octets that follow */
  trn_pld_report(ctx, w);

  /* Committed CIR seen by the read window */
  if (ctx->pac.committed_in_attempt) {
    for (tap = 0; tap < TRN_P_MAX; tap++) {
      ctx->out_cir_i[tap] = tap < ctx->cfg.period ? ctx->pac.cir_i[tap] : 0;
      ctx->out_cir_q[tap] = tap < ctx->cfg.period ? ctx->pac.cir_q[tap] : 0;
    }
    ctx->out_cir_taps = ctx->cfg.period;
  }
}

/* Follow the frame state */
void trn_seq_detect(trn_ctx *ctx) {
  if (ctx->finished || ctx->state != TRN_ST_SEARCH) return;
  if (ctx->cir_held) {
    trn_seq_finish(ctx, TRN_ERR_CIR_HELD);
    return;
  }
  ctx->state = TRN_ST_CFO;
}

void trn_seq_cfo_done(trn_ctx *ctx) {
  if (ctx->finished || ctx->state != TRN_ST_CFO) return;
  ctx->state = TRN_ST_ACCUM;
}

void trn_seq_sfd(trn_ctx *ctx) {
  if (ctx->unit_mode) ctx->unit.sfd = 1;
  if (ctx->finished) return;
  trn_sts_sfd(ctx, ctx->pac.sfd_index, ctx->pac.peak_tap,
              ctx->pac.slip_pending);
  trn_pld_sfd(ctx, ctx->pac.sfd_index);
  if (ctx->state != TRN_ST_ACCUM) return;
  ctx->state = TRN_ST_STS;
}

void trn_seq_pac_done(trn_ctx *ctx) {
  if (ctx->unit_mode) {
    ctx->unit.done = 1;
    return;
  }
  if (ctx->finished) return;
  trn_fpt_run(ctx);
  if (ctx->fpt.error) {
    trn_seq_finish(ctx, ctx->fpt.error);
    return;
  }
  trn_pld_fingers(ctx);
  if ((ctx->state == TRN_ST_STS || ctx->state == TRN_ST_PAYLOAD) && ctx->sts.done)
    trn_seq_sts_outcome(ctx);
}

/* The STS check ends the attempt, or leaves the payload to decide it */
static void trn_seq_sts_outcome(trn_ctx *ctx) {
  int code = trn_sts_check(ctx);
  if (code != TRN_OK || !ctx->pld.enabled) {
    trn_seq_finish(ctx, code);
    return;
  }
  ctx->pld.sts_passed = 1;
  if (ctx->pld.done) trn_seq_finish(ctx, TRN_OK);
}

/* A successful attempt also waits for the end of the STS window, and a
   payload attempt moves on to PAYLOAD there */
void trn_seq_sts_done(trn_ctx *ctx) {
  if (ctx->unit_mode || ctx->finished || ctx->state != TRN_ST_STS) return;
  if (ctx->pld.enabled) ctx->state = TRN_ST_PAYLOAD;
  if (ctx->fpt.done) trn_seq_sts_outcome(ctx);
}

/* Payload outcome: success in PAYLOAD after the STS check, errors in any running state */
void trn_seq_pld_done(trn_ctx *ctx) {
  if (ctx->unit_mode || ctx->finished) return;
  if (ctx->state == TRN_ST_PAYLOAD && ctx->pld.sts_passed) trn_seq_finish(ctx, TRN_OK);
}

void trn_seq_pld_error(trn_ctx *ctx, int code) {
  if (ctx->unit_mode || ctx->finished) return;
  trn_seq_finish(ctx, code);
}
