/* Trnava-UWB model accumulator alone */

#include <string.h>

#include "trn_model_int.h"

void trn_unit_pac_arm(trn_ctx *ctx) {
  trn_arm(ctx, 0);
  ctx->unit_mode = 1;
  memset(&ctx->unit, 0, sizeof(ctx->unit));
  ctx->unit.freeze_index = -1;
  ctx->unit.track_index = -1;
}

void trn_unit_pac_output(trn_ctx *ctx, int64_t index, int y_i, int y_q,
                         uint32_t mag, uint64_t time) {
  ctx->times[index & (TRN_TIME_RING - 1)] = time & 0xFFFFFFFFFFull;
  if (!trn_pac_wants(ctx, index)) return;
  if (index < ctx->cfg.period) return;
  trn_pac_mf(ctx, index, y_i, y_q, mag & 0xFFFFFu);
}

void trn_unit_pac_coh_start(trn_ctx *ctx, int64_t origin, int strong) {
  trn_pac_coh_start(ctx, origin, strong);
}

void trn_unit_pac_tag(trn_ctx *ctx, int64_t index, int ratio) {
  trn_pac_tag(ctx, index, ratio);
}

void trn_unit_pac_slip(trn_ctx *ctx, int64_t index, int late) {
  trn_pac_slip(ctx, index, late);
}

void trn_unit_pac_srch_restart(trn_ctx *ctx, int64_t origin) {
  trn_pac_srch_restart(ctx, origin);
}

int64_t trn_unit_pac_query(trn_ctx *ctx, int item) {
  const trn_pac_state *p = &ctx->pac;
  switch (item) {
    case TRN_UNIT_SEARCH_SUM:
      return ctx->unit.last_sum;
    case TRN_UNIT_SEARCH_POSITION:
      return ctx->unit.last_position;
    case TRN_UNIT_SFD:
      return ctx->unit.sfd;
    case TRN_UNIT_SFD_INDEX:
      return p->sfd_index;
    case TRN_UNIT_SFD_TIME:
      return (int64_t)p->sfd_time;
    case TRN_UNIT_DONE:
      return ctx->unit.done;
    case TRN_UNIT_ERROR:
      return ctx->unit.error;
    case TRN_UNIT_PEAK_TAP:
      return p->peak_tap;
    case TRN_UNIT_SYMBOLS:
      return p->commits;
    case TRN_UNIT_SLIPS:
      return p->slips;
    case TRN_UNIT_SLIP_PENDING:
      return p->slip_pending;
    case TRN_UNIT_SATURATED:
      return p->saturated;
    case TRN_UNIT_TRACK_COUNT:
      return ctx->unit.track_count;
    case TRN_UNIT_TRACK_INDEX:
      return ctx->unit.track_index;
    case TRN_UNIT_TRACK_RE:
      return ctx->unit.track_re;
    case TRN_UNIT_TRACK_IM:
      return ctx->unit.track_im;
    case TRN_UNIT_FREEZE_INDEX:
      return ctx->unit.freeze_index;
    case TRN_UNIT_PASSES:
      return p->pass_number;
    case TRN_UNIT_REJECTS:
      return p->rejects;
    case TRN_UNIT_SCALE:
      return p->scale;
    default:
      return 0;
  }
}

int trn_unit_pac_tap(trn_ctx *ctx, int tap, int quadrature) {
  if (tap < 0 || tap >= TRN_P_MAX) return 0;
  return quadrature ? ctx->pac.cir_q[tap] : ctx->pac.cir_i[tap];
}

int trn_unit_acq_sum(trn_ctx *ctx, int64_t index, int position,
                     uint32_t sum) {
  int unit_mode = ctx->unit_mode;
  ctx->unit_mode = 0;
  trn_acq_search_result(ctx, index, position, sum & 0x0FFFFFFFu);
  ctx->unit_mode = unit_mode;
  return ctx->acq.candidate || ctx->acq.detected;
}

void trn_unit_acq_tag(trn_ctx *ctx, int64_t index, int ratio) {
  trn_acq_tag(ctx, index, ratio);
}

int64_t trn_unit_acq_query(trn_ctx *ctx, int item) {
  const trn_acq_state *a = &ctx->acq;
  switch (item) {
    case TRN_UNIT_ACQ_PASSES:
      return a->search_pass;
    case TRN_UNIT_ACQ_FLOOR:
      return (int64_t)a->floor_prev;
    case TRN_UNIT_ACQ_THRESHOLD:
      return (int64_t)a->threshold;
    case TRN_UNIT_ACQ_CONFIRM:
      return a->confirm;
    case TRN_UNIT_ACQ_DETECTED:
      return a->detected;
    case TRN_UNIT_ACQ_CANDIDATE:
      return a->candidate;
    case TRN_UNIT_ACQ_RESUME:
      return a->search_resume;
    case TRN_UNIT_ACQ_PEAK_INDEX:
      return a->peak_index;
    case TRN_UNIT_ACQ_NUMBER:
      return a->pass_number;
    default:
      return 0;
  }
}

/* SEC-DED code of the CIR RAM */
static int trn_hamming_position(int j) {
  int position = 3;
  int count = 0;
  for (;; position++) {
    if ((position & (position - 1)) == 0) continue;
    if (count == j) return position;
    count++;
  }
}

uint64_t trn_model_secded_encode(uint64_t data) {
  uint64_t word = data & 0x00FFFFFFFFFFFFFFull;
  int check = 0;
  int parity = 0;
  int j;
  int k;
  for (j = 0; j < 56; j++)
    if ((data >> j) & 1u) check ^= trn_hamming_position(j);
  word |= (uint64_t)check << 56;
  for (k = 0; k < 62; k++) parity ^= (int)((word >> k) & 1u);
  word |= (uint64_t)parity << 62;
  return word;
}

int trn_model_secded_decode(uint64_t word, uint64_t *data) {
  uint64_t value = word & 0x00FFFFFFFFFFFFFFull;
  int syndrome = (int)((word >> 56) & 0x3Fu);
  int parity = 0;
  int j;
  int k;
  for (j = 0; j < 56; j++)
    if ((word >> j) & 1u) syndrome ^= trn_hamming_position(j);
  for (k = 0; k < 63; k++) parity ^= (int)((word >> k) & 1u);
  if (data) *data = value;
  if (!parity) return syndrome ? 2 : 0;
  if (syndrome == 0 || (syndrome & (syndrome - 1)) == 0) return 1;
  if (syndrome == 63) return 2;
  for (j = 0; j < 56; j++) {
    if (trn_hamming_position(j) == syndrome) {
      if (data) *data = value ^ ((uint64_t)1 << j);
      return 1;
    }
  }
  return 2;
}
