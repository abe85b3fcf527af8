/* Trnava-UWB model preamble accumulator and SFD detector */

#include <string.h>

#include "trn_model_int.h"

#define TRN_CIR_MAX ((int64_t)(1 << 27) - 1)
#define TRN_CIR_MIN (-(int64_t)(1 << 27))
#define TRN_UNITY 16384

enum {
  TRN_PAC_OFF = 0,
  TRN_PAC_SEARCH = 1,
  TRN_PAC_WAIT = 2,
  TRN_PAC_COHERENT = 3,
  TRN_PAC_TEST = 4,
  TRN_PAC_DONE = 5
};

typedef unsigned __int128 trn_u128;

/* Search sum update, for unit testbenches */
uint32_t trn_model_search_update(uint32_t sum, uint32_t mag, int leak_shift,
                                 int first, int *saturated) {
  int k = leak_shift ? leak_shift : 1;
  uint64_t next;
  if (first) return mag;
  next = (uint64_t)sum - (sum >> k) + mag;
  if (next > 0x0FFFFFFFu) {
    if (saturated) *saturated = 1;
    next = 0x0FFFFFFFu;
  }
  return (uint32_t)next;
}

static int64_t trn_sat28(int64_t value, int *clipped) {
  if (value > TRN_CIR_MAX) {
    *clipped = 1;
    return TRN_CIR_MAX;
  }
  if (value < TRN_CIR_MIN) {
    *clipped = 1;
    return TRN_CIR_MIN;
  }
  return value;
}

static int64_t trn_scale_tap(int64_t tap, int64_t scale, int *clipped) {
  return trn_sat28(trn_asr(tap * scale + 8192, 14), clipped);
}

/* Coherent tap update, for unit testbenches */
void trn_model_coherent_update(int32_t committed_i, int32_t committed_q,
                               int32_t scale, int32_t mf_i, int32_t mf_q,
                               int first, int32_t *new_i, int32_t *new_q,
                               int *saturated) {
  int clipped = 0;
  if (first) {
    *new_i = mf_i;
    *new_q = mf_q;
    return;
  }
  *new_i = (int32_t)trn_sat28(
      trn_scale_tap(committed_i, scale, &clipped) + mf_i, &clipped);
  *new_q = (int32_t)trn_sat28(
      trn_scale_tap(committed_q, scale, &clipped) + mf_q, &clipped);
  if (saturated && clipped) *saturated = 1;
}

static int64_t trn_fold(int64_t scale, int ratio) {
  int64_t v = trn_asr(scale * ratio + 8192, 14);
  return v > 262143 ? 262143 : v;
}

void trn_pac_arm(trn_ctx *ctx) {
  trn_pac_state *p = &ctx->pac;
  int32_t keep_i[TRN_P_MAX];
  int32_t keep_q[TRN_P_MAX];

  /* Keep the committed set of earlier attempts */
  memcpy(keep_i, p->cir_i, sizeof(keep_i));
  memcpy(keep_q, p->cir_q, sizeof(keep_q));
  memset(p, 0, sizeof(*p));
  memcpy(p->cir_i, keep_i, sizeof(keep_i));
  memcpy(p->cir_q, keep_q, sizeof(keep_q));
  p->mode = TRN_PAC_SEARCH;
  p->search_origin = ctx->cfg.period;
  p->scale = TRN_UNITY;
  p->peak_tap = ctx->cfg.period / 4;
  ctx->trace[TRN_TRACE_PEAK_TAP] = p->peak_tap;
}

int trn_pac_wants(trn_ctx *ctx, int64_t n) {
  const trn_pac_state *p = &ctx->pac;
  switch (p->mode) {
    case TRN_PAC_SEARCH:
      return 1;
    case TRN_PAC_WAIT:
    case TRN_PAC_COHERENT:
    case TRN_PAC_TEST:
      return n >= p->pass_start;
    default:
      return 0;
  }
}

void trn_pac_tag(trn_ctx *ctx, int64_t index, int ratio) {
  trn_pac_state *p = &ctx->pac;
  if (p->tag_count == TRN_PAC_TAGS) {
    memmove(p->tag_index, p->tag_index + 1,
            sizeof(p->tag_index[0]) * (TRN_PAC_TAGS - 1));
    memmove(p->tag_ratio, p->tag_ratio + 1,
            sizeof(p->tag_ratio[0]) * (TRN_PAC_TAGS - 1));
    p->tag_count--;
  }
  p->tag_index[p->tag_count] = index;
  p->tag_ratio[p->tag_count] = ratio;
  p->tag_count++;
}

void trn_pac_slip(trn_ctx *ctx, int64_t index, int late) {
  trn_pac_state *p = &ctx->pac;
  if (p->mode != TRN_PAC_WAIT && p->mode != TRN_PAC_COHERENT &&
      p->mode != TRN_PAC_TEST)
    return;
  if (index < p->origin) return;
  if (p->slip_count >= TRN_PAC_SLIPS) return;
  p->slip_index[p->slip_count] = index;
  p->slip_late[p->slip_count] = late;
  p->slip_count++;
}

/* Hold the last drift event of the front end */
void trn_pac_drift(trn_ctx *ctx, int64_t index, int frac) {
  trn_pac_state *p = &ctx->pac;
  p->drift_event_valid = 1;
  p->drift_event_index = index;
  p->drift_event_frac = frac;
}

void trn_pac_coh_start(trn_ctx *ctx, int64_t origin, int strong) {
  trn_pac_state *p = &ctx->pac;
  int period = ctx->cfg.period;
  if (p->mode != TRN_PAC_SEARCH || ctx->cir_held) return;
  trn_fe_coh_start(ctx, origin);
  p->mode = TRN_PAC_WAIT;
  p->strong = strong;
  p->origin = origin;
  p->pass_start = origin;
  p->pass_boundary = origin - period;
  p->pass_number = 0;
  p->scale = TRN_UNITY;
  p->level_due = 0;
  p->prev_level = 0;
  p->band_count = 0;
  p->counted = 0;
}

/* Start a new search pass 0 at output origin */
void trn_pac_srch_restart(trn_ctx *ctx, int64_t origin) {
  trn_pac_state *p = &ctx->pac;
  if (p->mode != TRN_PAC_SEARCH) return;
  p->search_origin = origin;
}

/* Whether a tag lies in the open range (low, high) */
static int trn_pac_tag_between(const trn_pac_state *p, int64_t low,
                               int64_t high, int64_t floor_index) {
  int i;
  for (i = 0; i < p->tag_count; i++) {
    int64_t t = p->tag_index[i];
    if (t <= floor_index) continue;
    if (t > low && t < high) return 1;
  }
  return 0;
}

/* Fold the ratios of every tag in (low, high] */
static int64_t trn_pac_fold_range(const trn_pac_state *p, int64_t scale,
                                  int64_t low, int64_t high,
                                  int64_t floor_index) {
  int i;
  for (i = 0; i < p->tag_count; i++) {
    int64_t t = p->tag_index[i];
    if (t <= floor_index) continue;
    if (t > low && t <= high) scale = trn_fold(scale, p->tag_ratio[i]);
  }
  return scale;
}

/* Normalised symbol metric in units of 1/256 */
static int trn_pac_metric(const trn_pac_state *p) {
  trn_u128 v;
  uint64_t magnitude;
  if (p->commits == 0) return 256;
  if (p->e_c == 0) return 0;
  magnitude = (uint64_t)trn_abs64(p->m_re);
  v = ((trn_u128)magnitude * (uint64_t)p->commits * 256u) / p->e_c;
  if (p->m_re >= 0) return v > 511 ? 511 : (int)v;
  return v > 512 ? -512 : -(int)v;
}

static int trn_pac_peak(const int32_t *cir_i, const int32_t *cir_q,
                        int period) {
  int64_t best = -1;
  int peak = 0;
  int t;
  for (t = period / 4 - 16; t <= period / 4 + 16; t++) {
    int64_t m = trn_abs64(cir_i[t]) + trn_abs64(cir_q[t]);
    if (m > best) {
      best = m;
      peak = t;
    }
  }
  return peak;
}

/* Commit the written set */
static void trn_pac_commit(trn_ctx *ctx, int count_symbol) {
  trn_pac_state *p = &ctx->pac;
  int period = ctx->cfg.period;
  memcpy(p->cir_i, p->new_i, sizeof(p->cir_i[0]) * (size_t)period);
  memcpy(p->cir_q, p->new_q, sizeof(p->cir_q[0]) * (size_t)period);

  if (count_symbol) p->drift_sum += (uint32_t)(int32_t)p->drift_frac;

  if (count_symbol && p->commits < 65535) p->commits++;
  p->scale = TRN_UNITY;
  if (p->slip_pending) {
    p->slips--;
    p->slip_pending = 0;
  }

  /* Keep the acquisition peak until four symbols are committed */
  p->peak_tap = p->commits < TRN_PAC_PEAK_SYMBOLS
                    ? period / 4
                    : trn_pac_peak(p->cir_i, p->cir_q, period);
  if (p->pass_saturated) p->saturated = 1;
  p->committed_in_attempt = 1;
  ctx->trace[TRN_TRACE_COMMITS] = p->commits;
  ctx->trace[TRN_TRACE_PEAK_TAP] = p->peak_tap;
}

/* Send a tracking error vector normalised to 31 bits */
static void trn_pac_track(trn_ctx *ctx, int d, int64_t index) {
  trn_pac_state *p = &ctx->pac;
  int64_t re = d * p->m_re;
  int64_t im = d * p->m_im;
  uint64_t bits = (uint64_t)trn_abs64(re) | (uint64_t)trn_abs64(im);
  int length = 0;
  int shift;
  while (bits) {
    length++;
    bits >>= 1;
  }
  shift = length > 30 ? length - 30 : 0;
  trn_fe_track(ctx, index, (int32_t)trn_asr(re, shift),
               (int32_t)trn_asr(im, shift));
}

/* Correlate the SFD history */
static void trn_pac_sfd_check(trn_ctx *ctx, int j) {
  trn_pac_state *p = &ctx->pac;
  const trn_cfg *c = &ctx->cfg;
  int count = c->sfd_count;
  int64_t corr = 0;
  int mismatches = 0;
  int nonzero = 0;
  int i;

  if (j < count - 1) return;
  for (i = 0; i < count; i++) {
    int h = p->history_count - count + i;
    int s = c->sfd_pattern[i];
    if (s) nonzero++;
    if (p->history_erased[h]) continue;
    corr += (int64_t)s * p->history_r[h];
    if (s != p->history_d[h]) mismatches++;
  }
  if (corr >= (int64_t)c->sfd_corr * nonzero) {
    if (mismatches <= c->sfd_mismatch_max) {
      p->sfd_found = 1;
      p->sfd_pass = j;
      p->sfd_index = p->pass_start;
      p->sfd_time = trn_time_of(ctx, p->pass_start);
      p->drift_ref = p->drift_frac;
      ctx->trace[TRN_TRACE_SFD_INDEX] = p->pass_start;
    } else {
      p->rejects++;
    }
  }
}

static void trn_pac_history(trn_pac_state *p, int r, int d, int erased) {
  if (p->history_count == 16) {
    memmove(p->history_r, p->history_r + 1, sizeof(int) * 15);
    memmove(p->history_d, p->history_d + 1, sizeof(int) * 15);
    memmove(p->history_erased, p->history_erased + 1, sizeof(int) * 15);
    p->history_count--;
  }
  p->history_r[p->history_count] = r;
  p->history_d[p->history_count] = d;
  p->history_erased[p->history_count] = erased;
  p->history_count++;
}

/* Passes from the first value that is not +1 to the SFD pass */
static int trn_pac_negative_span(const trn_cfg *c) {
  int i;
  for (i = 0; i < c->sfd_count; i++)
    if (c->sfd_pattern[i] != 1) return c->sfd_count - 1 - i;
  return 0;
}

/* Whether the pass span passes back entered the history as a -1 */
static int trn_pac_history_negative(const trn_pac_state *p, int span) {
  int h = p->history_count - 1 - span;
  if (h < 0) return 0;
  return !p->history_erased[h] && p->history_d[h] == -1;
}

/* Take one waiting slip at a pass boundary */
static int trn_pac_take_slip(trn_pac_state *p, int64_t limit) {
  int best = -1;
  int i;
  int late;
  for (i = 0; i < p->slip_count; i++) {
    if (p->slip_index[i] >= limit) continue;
    if (best < 0 || p->slip_index[i] < p->slip_index[best]) best = i;
  }
  if (best < 0) return 0;
  late = p->slip_late[best];
  for (i = best + 1; i < p->slip_count; i++) {
    p->slip_index[i - 1] = p->slip_index[i];
    p->slip_late[i - 1] = p->slip_late[i];
  }
  p->slip_count--;
  if (late) {
    p->slips++;
    return 1;
  }
  if (p->slip_pending == 0) p->slip_pending = -1;
  return 0;
}

/* Finish the attempt's CIR after the test pass */
static void trn_pac_finish(trn_ctx *ctx) {
  trn_pac_state *p = &ctx->pac;
  int period = ctx->cfg.period;

  /* The pending scale of the second test pass already holds the fold list
     of the first, so only the tags since its start are left */
  int64_t final_scale = trn_pac_fold_range(p, p->scale, p->pass_boundary,
                                            p->pass_start + period - 1,
                                            p->origin - period);

  if (final_scale != TRN_UNITY || p->slip_pending) {
    int t;
    int clipped = 0;
    for (t = 0; t < period; t++) {
      int from = (t - p->slip_pending) % period;
      p->new_i[t] = (int32_t)trn_scale_tap(p->cir_i[from], final_scale, &clipped);
      p->new_q[t] = (int32_t)trn_scale_tap(p->cir_q[from], final_scale, &clipped);
    }
    p->pass_saturated = clipped;
    trn_pac_commit(ctx, 0);
  }

  p->mode = TRN_PAC_DONE;
  p->done = 1;
  p->done_peak_tap = p->peak_tap;
  p->done_symbols = p->commits;
  p->done_slip_pending = p->slip_pending;
  p->done_freq = trn_fe_final_freq(ctx);
  ctx->trace[TRN_TRACE_DONE_INDEX] = p->pass_start + period - 1;
  trn_seq_pac_done(ctx);
}

/* Close a coherent pass */
static int trn_pac_decision(const trn_cfg *c, int r) {
  return r > c->sfd_plus ? 1 : (r < -c->sfd_plus ? -1 : 0);
}

/* Metric of a wait pass brought to the measured level */
static int trn_pac_wait_metric(int r, int level_m) {
  int64_t magnitude = r < 0 ? -(int64_t)r : r;
  int64_t v = magnitude * 256 / level_m;
  if (r >= 0) return v > 511 ? 511 : (int)v;
  return v > 512 ? -512 : -(int)v;
}

static void trn_pac_pass_end(trn_ctx *ctx) {
  trn_pac_state *p = &ctx->pac;
  const trn_cfg *c = &ctx->cfg;
  int period = c->period;
  int64_t floor_index = p->origin - period;
  int64_t start = p->pass_start;
  int64_t boundary = p->pass_boundary;
  int j = p->pass_number;
  int erased = trn_pac_tag_between(p, boundary, start + period, floor_index);
  int level = 0;
  int wait = p->prev_level;
  int commit = 0;
  int r_raw = trn_pac_metric(p);
  int r = r_raw;
  int d = trn_pac_decision(c, r);
  int magnitude = r_raw < 0 ? -r_raw : r_raw;
  int had_reference = p->commits > 0;
  int64_t event_index = start + period + TRN_EVENT_LEAD;
  int span = trn_pac_negative_span(c);
  int counted;
  int negative;
  int few_symbols;
  int late;
  int i;

  ctx->trace[TRN_TRACE_PASSES] = j + 1;
  if (ctx->debug)
    fprintf(stderr,
            "pac: pass %d start %lld erased %d N %d r %d d %d m %lld %lld "
            "scale %lld slip %d peak %d freq %d due %d wait %d\n",
            j, (long long)start, erased, p->commits, r, d, (long long)p->m_re,
            (long long)p->m_im, (long long)p->scale, p->slip_pending,
            p->peak_tap, ctx->fe.freq, p->level_due, wait);

  /* Bring a wait pass to the measured level */
  if (wait) {
    r = trn_pac_wait_metric(r_raw, p->level_m);
    d = trn_pac_decision(c, r);
  }

  /* Sum the two test passes after the SFD */
  if (p->mode == TRN_PAC_TEST) {
    if (!erased) {
      p->test_sum += r;
      p->test_count++;
    }
    if (p->test_passes == 0) {
      p->test_passes = 1;
      p->scale = trn_pac_fold_range(p, p->scale, boundary, start, floor_index);
      if (wait) p->scale = trn_fold(p->scale, 64 * p->level_m);
      p->prev_level = 0;
      p->pass_boundary = start;
      p->pass_start = start + period;
      p->pass_number = j + 1;
      return;
    }
    if (p->test_count > 0 &&
        p->test_sum > (int64_t)p->test_count * c->sfd_false) {
      p->mode = TRN_PAC_OFF;
      trn_seq_finish(ctx, TRN_ERR_FALSE_SFD);
      return;
    }
    p->slip_pending = p->slip_before_test;
    trn_pac_finish(ctx);
    return;
  }

  /* Classify a level pass, then decide whether a level is due */
  if (p->level_due && !erased && d != 1 && magnitude > c->sfd_plus / 4) {
    level = 1;
    p->level_m = magnitude < 16 ? 16 : (magnitude > 512 ? 512 : magnitude);
    r = r_raw > 0 ? 256 : -256;
    d = r_raw > 0 ? 1 : -1;
  }
  commit = !erased && !level && !wait && d == 1;
  if (erased && had_reference) p->level_due = 1;
  if (p->band_count >= 3) p->level_due = 1;
  if (commit || level) p->level_due = 0;

  /* Count passes in band, where a faint pass keeps the count */
  if (erased || level || wait || !had_reference || magnitude > c->sfd_plus)
    p->band_count = 0;
  else if (magnitude > c->sfd_plus / 4)
    p->band_count++;

  /* Track, freeze and commit */
  if (had_reference && !erased && d != 0) trn_pac_track(ctx, d, event_index);
  if (!p->freeze_sent && had_reference && (erased || d != 1)) {
    p->freeze_sent = 1;
    trn_fe_freeze(ctx, event_index);
  }
  if (commit) trn_pac_commit(ctx, 1);

  /* Look for the SFD */
  trn_pac_history(p, r, d, erased);
  trn_pac_sfd_check(ctx, j);
  if (p->sfd_found) {
    if (!p->freeze_sent) {
      p->freeze_sent = 1;
      trn_fe_freeze(ctx, event_index);
    }
    trn_seq_sfd(ctx);
    if (ctx->finished) return;
  }

  /* Look back for a -1 pass, after a strong detection only */
  negative = p->strong && j >= span && trn_pac_history_negative(p, span);

  /* Check the committed symbols at the 2 N_sfd-th counted pass, after a
     strong detection only */
  counted = !erased && !level && !wait;
  if (counted) p->counted++;
  few_symbols = p->strong && counted && p->counted == 2 * c->sfd_count &&
                p->commits < c->sfd_count;
  if (!p->sfd_found && (j == c->sfd_timeout || negative || few_symbols)) {
    /* The next pass has started before the timeout is reported, so its
       boundary slip is already counted */
    trn_pac_take_slip(p, start + period);
    p->mode = TRN_PAC_OFF;
    trn_seq_finish(ctx, TRN_ERR_SFD_TIMEOUT);
    return;
  }

  /* Carry the pending scale, then the level ratio of the pass before */
  if (commit) {
    p->scale = TRN_UNITY;
  } else {
    p->scale = trn_pac_fold_range(p, p->scale, boundary, start, floor_index);
    if (wait) p->scale = trn_fold(p->scale, 64 * p->level_m);
  }
  p->prev_level = level;

  /* Move to the next pass, keeping the slip state for the test pass */
  p->slip_before_test = p->slip_pending;
  late = trn_pac_take_slip(p, start + period);
  p->pass_boundary = start;
  p->pass_start = start + period + late;
  p->pass_number = j + 1;
  if (p->sfd_found) p->mode = TRN_PAC_TEST;

  /* Drop tags that no later pass can see */
  i = 0;
  while (i < p->tag_count && p->tag_index[i] <= p->pass_boundary) i++;
  if (i) {
    memmove(p->tag_index, p->tag_index + i,
            sizeof(p->tag_index[0]) * (size_t)(p->tag_count - i));
    memmove(p->tag_ratio, p->tag_ratio + i,
            sizeof(p->tag_ratio[0]) * (size_t)(p->tag_count - i));
    p->tag_count -= i;
  }
}

void trn_pac_mf(trn_ctx *ctx, int64_t n, int32_t y_i, int32_t y_q,
                uint32_t mag) {
  trn_pac_state *p = &ctx->pac;
  const trn_cfg *c = &ctx->cfg;
  int period = c->period;

  /* Update the leaky search sum */
  if (p->mode == TRN_PAC_SEARCH) {
    int64_t offset = n - period;
    int position = (int)(offset % period);
    int first = n >= p->search_origin && n - p->search_origin < period;
    int k = c->acq_leak_shift ? c->acq_leak_shift : 1;
    int saturated = 0;
    p->search_sum[position] = trn_model_search_update(
        p->search_sum[position], mag, k, first, &saturated);
    if (saturated) p->saturated = 1;
    trn_acq_search_result(ctx, n, position, p->search_sum[position]);
    return;
  }

  if (p->mode == TRN_PAC_WAIT && n >= p->origin) p->mode = TRN_PAC_COHERENT;
  if (p->mode != TRN_PAC_COHERENT && p->mode != TRN_PAC_TEST) return;
  if (n < p->pass_start) return;

  /* Update one tap */
  {
    int t = (int)(n - p->pass_start);
    int clipped = 0;
    if (t == 0) {
      p->drift_frac = p->drift_event_valid &&
                              p->drift_event_index == p->pass_start
                          ? p->drift_event_frac
                          : 0;
      p->m_re = 0;
      p->m_im = 0;
      p->e_c = 0;
      p->pass_saturated = 0;
    }
    if (p->commits == 0) {
      p->new_i[t] = y_i;
      p->new_q[t] = y_q;
    } else {
      int from = (t - p->slip_pending) % period;
      int64_t cs_i;
      int64_t cs_q;

      /* Read a planted uncorrectable word */
      if (p->ram_flip_valid && from == p->ram_flip_tap && n >= p->ram_flip_index) {
        trn_seq_finish(ctx, TRN_ERR_RAM);
        return;
      }
      cs_i = trn_scale_tap(p->cir_i[from], p->scale, &clipped);
      cs_q = trn_scale_tap(p->cir_q[from], p->scale, &clipped);
      p->new_i[t] = (int32_t)trn_sat28(cs_i + y_i, &clipped);
      p->new_q[t] = (int32_t)trn_sat28(cs_q + y_q, &clipped);
      if (t >= p->peak_tap - 2 && t <= p->peak_tap + 2) {
        p->m_re += (int64_t)y_i * cs_i + (int64_t)y_q * cs_q;
        p->m_im += (int64_t)y_q * cs_i - (int64_t)y_i * cs_q;
        p->e_c += (uint64_t)(cs_i * cs_i) + (uint64_t)(cs_q * cs_q);
      }
    }
    if (clipped) p->pass_saturated = 1;
    if (t == period - 1) trn_pac_pass_end(ctx);
  }
}

/* Plant an uncorrectable word at a committed tap, read from output n on */
void trn_ram_flip(trn_ctx *ctx, int tap, int64_t n) {
  trn_pac_state *p = &ctx->pac;
  p->ram_flip_valid = 1;
  p->ram_flip_tap = tap;
  p->ram_flip_index = n;
}
