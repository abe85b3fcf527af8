/* Trnava-UWB model sequence unit */

#include <string.h>

#include "trn_model_int.h"

static uint8_t trn_sbox[256];
static int trn_sbox_ready;

/* Multiply in GF(2^8) modulo x^8 + x^4 + x^3 + x + 1 */
static uint8_t trn_gf_mul(uint8_t a, uint8_t b) {
  uint8_t product = 0;
  while (b) {
    if (b & 1u) product ^= a;
    a = (uint8_t)((a << 1) ^ ((a & 0x80u) ? 0x1Bu : 0x00u));
    b >>= 1;
  }
  return product;
}

static uint8_t trn_rotl8(uint8_t value, int shift) {
  return (uint8_t)((value << shift) | (value >> (8 - shift)));
}

/* Build the S-box from the field inverse and the affine map */
static void trn_sbox_build(void) {
  int x;
  if (trn_sbox_ready) return;
  for (x = 0; x < 256; x++) {
    uint8_t inverse = 0;
    int y;
    if (x)
      for (y = 1; y < 256; y++)
        if (trn_gf_mul((uint8_t)x, (uint8_t)y) == 1u) {
          inverse = (uint8_t)y;
          break;
        }
    trn_sbox[x] = (uint8_t)(inverse ^ trn_rotl8(inverse, 1) ^
                            trn_rotl8(inverse, 2) ^ trn_rotl8(inverse, 3) ^
                            trn_rotl8(inverse, 4) ^ 0x63u);
  }
  trn_sbox_ready = 1;
}

uint8_t trn_model_aes_sbox(uint8_t x) {
  trn_sbox_build();
  return trn_sbox[x];
}

/* Expand the 44 key words, byte 0 of a word first */
void trn_model_aes128_expand(const uint8_t key[16], uint8_t round_keys[176]) {
  uint8_t rcon = 0x01;
  int i;
  trn_sbox_build();
  memcpy(round_keys, key, 16);
  for (i = 4; i < 44; i++) {
    uint8_t word[4];
    int k;
    memcpy(word, round_keys + 4 * (i - 1), 4);
    if (i % 4 == 0) {
      uint8_t first = word[0];
      word[0] = (uint8_t)(trn_sbox[word[1]] ^ rcon);
      word[1] = trn_sbox[word[2]];
      word[2] = trn_sbox[word[3]];
      word[3] = trn_sbox[first];
      rcon = trn_gf_mul(rcon, 2);
    }
    for (k = 0; k < 4; k++)
      round_keys[4 * i + k] = (uint8_t)(round_keys[4 * (i - 4) + k] ^ word[k]);
  }
}

/* Encrypt one block, state byte 4c + r in row r of column c */
static void trn_aes128_rounds(const uint8_t round_keys[176],
                              const uint8_t in[16], uint8_t out[16]) {
  uint8_t state[16];
  int round;
  int k;

  for (k = 0; k < 16; k++) state[k] = (uint8_t)(in[k] ^ round_keys[k]);

  for (round = 1; round <= 10; round++) {
    uint8_t shifted[16];
    int c;

    /* SubBytes and ShiftRows */
    for (c = 0; c < 4; c++) {
      int r;
      for (r = 0; r < 4; r++)
        shifted[4 * c + r] = trn_sbox[state[4 * ((c + r) % 4) + r]];
    }

    /* MixColumns, skipped in the last round */
    if (round < 10) {
      for (c = 0; c < 4; c++) {
        const uint8_t *a = shifted + 4 * c;
        state[4 * c + 0] = (uint8_t)(trn_gf_mul(a[0], 2) ^ trn_gf_mul(a[1], 3) ^
                                     a[2] ^ a[3]);
        state[4 * c + 1] = (uint8_t)(a[0] ^ trn_gf_mul(a[1], 2) ^
                                     trn_gf_mul(a[2], 3) ^ a[3]);
        state[4 * c + 2] = (uint8_t)(a[0] ^ a[1] ^ trn_gf_mul(a[2], 2) ^
                                     trn_gf_mul(a[3], 3));
        state[4 * c + 3] = (uint8_t)(trn_gf_mul(a[0], 3) ^ a[1] ^ a[2] ^
                                     trn_gf_mul(a[3], 2));
      }
    } else {
      memcpy(state, shifted, 16);
    }

    /* AddRoundKey */
    for (k = 0; k < 16; k++) state[k] ^= round_keys[16 * round + k];
  }
  memcpy(out, state, 16);
}

void trn_model_aes128(const uint8_t key[16], const uint8_t in[16],
                      uint8_t out[16]) {
  uint8_t round_keys[176];
  trn_model_aes128_expand(key, round_keys);
  trn_aes128_rounds(round_keys, in, out);
}

/* Counter block b is (V + b) mod 2^128, big-endian */
void trn_model_sts_counter(const uint8_t counter[16], uint32_t block,
                           uint8_t out[16]) {
  uint32_t carry = block;
  int k;
  for (k = 15; k >= 0; k--) {
    uint32_t sum = (uint32_t)counter[k] + (carry & 0xFFu);
    out[k] = (uint8_t)sum;
    carry = (carry >> 8) + (sum >> 8);
  }
}

/* Polarity of every pulse of B blocks, +1 for a bit of one */
void trn_model_sts_polarities(const uint8_t key[16], const uint8_t counter[16],
                              int blocks, int8_t *polarity) {
  uint8_t round_keys[176];
  int block;
  trn_model_aes128_expand(key, round_keys);
  for (block = 0; block < blocks; block++) {
    uint8_t input[16];
    uint8_t output[16];
    int i;
    trn_model_sts_counter(counter, (uint32_t)block, input);
    trn_aes128_rounds(round_keys, input, output);
    for (i = 0; i < 128; i++)
      polarity[128 * block + i] =
          (int8_t)(((output[i / 8] >> (7 - (i % 8))) & 1u) ? 1 : -1);
  }
}

/* Key or counter bytes from four registers, byte 4n in bits [31:24] */
void trn_sts_bytes(const uint32_t *words, uint8_t bytes[16]) {
  int k;
  for (k = 0; k < 16; k++)
    bytes[k] = (uint8_t)(words[k / 4] >> (24 - 8 * (k % 4)));
}

/* Latch the key, counter and window settings at arm */
void trn_sts_arm(trn_ctx *ctx) {
  trn_sts_state *w = &ctx->sts;
  const uint32_t *r = ctx->regs;
  int blocks = ctx->cfg.sts_blocks;

  trn_sts_bytes(r + (TRN_REG_STS_KEY0 >> 2), w->key);
  trn_sts_bytes(r + (TRN_REG_STS_COUNTER0 >> 2), w->counter);
  w->fresh = ctx->sts_fresh;
  ctx->sts_commit_since_arm = 0;
  w->trk_en = (int)trn_field(r[TRN_REG_STS_CFG >> 2], 0, 1);
  w->spread = ctx->cfg.spread;
  w->blocks = blocks < 8 ? 8 : (blocks > 32 ? 32 : blocks);
  w->pulses = 128 * w->blocks;
  trn_model_sts_polarities(w->key, w->counter, w->blocks, w->polarity);

  /* The taps and the saturation flag stay until the next SFD */
  w->running = 1;
  w->placed = 0;
  w->slip_count = 0;
  w->slip_next = 0;
  w->late = 0;
  w->early = 0;
  w->last_index = -1;
  w->done = 0;
  w->done_index = -1;
  w->accumulated = 0;
  w->block = 0;
  w->block_re = 0;
  w->block_im = 0;
  w->run_re = 0;
  w->run_im = 0;
  w->track_count = 0;
  w->mid_valid = 0;
  w->mid_index = 0;
  w->origin_valid = 0;
  w->origin = 0;
  w->pnr_min = (int)trn_field(r[TRN_REG_STS_LIMITS >> 2], 0, 16);
  w->amp_min = (int)trn_field(r[TRN_REG_STS_LIMITS >> 2], 16, 16);
  w->path_limit = (int)trn_field(r[TRN_REG_PATH_LIMIT >> 2], 0, 16);
  w->path_mult = (int)trn_field(r[TRN_REG_PATH_LIMIT >> 2], 16, 8);
  w->path_tap = -1;
  w->path_distance = 0;
  memset(&w->first, 0, sizeof(w->first));
}

void trn_sts_commit(trn_ctx *ctx) {
  ctx->sts_fresh = 1;
  ctx->sts_commit_since_arm = 1;
}

void trn_sts_slip(trn_ctx *ctx, int64_t index, int late) {
  trn_sts_state *w = &ctx->sts;
  if (!w->running || w->slip_count >= TRN_STS_SLIPS) return;
  w->slip_index[w->slip_count] = index;
  w->slip_late[w->slip_count] = late;
  w->slip_count++;
}

/* Send the block error vector, normalised to 31 bits */
static void trn_sts_track(trn_ctx *ctx, int64_t n) {
  trn_sts_state *w = &ctx->sts;
  int64_t re = w->block_re * w->run_re + w->block_im * w->run_im;
  int64_t im = w->block_im * w->run_re - w->block_re * w->run_im;
  uint64_t bits = (uint64_t)trn_abs64(re) | (uint64_t)trn_abs64(im);
  int length = 0;
  int shift;
  int32_t out_re;
  int32_t out_im;
  while (bits) {
    length++;
    bits >>= 1;
  }
  shift = length > 30 ? length - 30 : 0;
  out_re = (int32_t)trn_asr(re, shift);
  out_im = (int32_t)trn_asr(im, shift);
  if (w->track_count < TRN_STS_TRACKS) {
    w->track_index[w->track_count] = n + TRN_EVENT_LEAD;
    w->track_re[w->track_count] = out_re;
    w->track_im[w->track_count] = out_im;
    w->track_count++;
  }
  trn_fe_track(ctx, n + TRN_EVENT_LEAD, out_re, out_im);
}

/* Add one sample to the 16 taps of its row */
static void trn_sts_accumulate(trn_sts_state *w, int64_t v, int y_i, int y_q) {
  int row = (int)(v & 15);
  int64_t first = (v + 128) >> 4;
  int column;
  for (column = 0; column < 16; column++) {
    int64_t k = first - column;
    int tap = 16 * column + row;
    int64_t sum_i;
    int64_t sum_q;
    if (k < 0 || k >= w->pulses) continue;
    sum_i = w->tap_i[tap] + (int64_t)w->polarity[k] * y_i;
    sum_q = w->tap_q[tap] + (int64_t)w->polarity[k] * y_q;
    if (sum_i < -(1 << 19) || sum_i > (1 << 19) - 1 || sum_q < -(1 << 19) ||
        sum_q > (1 << 19) - 1)
      w->saturated = 1;
    w->tap_i[tap] = (int32_t)trn_sat(sum_i, -(1 << 19), (1 << 19) - 1);
    w->tap_q[tap] = (int32_t)trn_sat(sum_q, -(1 << 19), (1 << 19) - 1);
  }
}

/* Place one sample in the window */
static void trn_sts_window(trn_ctx *ctx, int64_t n, int y_i, int y_q) {
  trn_sts_state *w = &ctx->sts;
  int64_t last = 16 * (int64_t)(w->pulses - 1) + 127;
  int dropped = 0;
  int64_t v;

  /* Take the slips up to this sample */
  while (w->slip_next < w->slip_count && w->slip_index[w->slip_next] <= n) {
    int i = w->slip_next++;
    if (w->slip_index[i] < w->sfd_index) continue;
    if (w->slip_late[i]) {
      w->late++;
      if (w->slip_index[i] == n) dropped = 1;
    } else {
      w->early++;
    }
  }
  if (dropped) return;
  v = n - w->reference - w->late + w->early;

  if (v >= -128 && v <= last) {
    trn_sts_accumulate(w, v, y_i, y_q);
    w->accumulated++;

    /* Centre tap block sums for the tracking loop */
    if ((v & 15) == 0 && v >= 0 && (v >> 4) < w->pulses) {
      w->block_re += w->polarity[v >> 4] * y_i;
      w->block_im += w->polarity[v >> 4] * y_q;
    }
  }

  /* Origin of tap 0 for pulse 0, with the slips counted up to position 0 */
  if (!w->origin_valid && v >= 0) {
    w->origin_valid = 1;
    w->origin = w->reference - 128 + w->late - w->early - w->sfd_index;
  }

  /* Block ends and the middle pulse, on every sample that is not dropped */
  while (w->block < w->blocks && v >= 16 * (128 * (int64_t)w->block + 127)) {
    if (w->block >= 1 && w->trk_en) trn_sts_track(ctx, n);
    w->run_re += w->block_re;
    w->run_im += w->block_im;
    w->block_re = 0;
    w->block_im = 0;
    w->block++;
  }
  if (!w->mid_valid && v >= 8 * (int64_t)w->pulses - 2048) {
    w->mid_valid = 1;
    w->mid_index = n + 2048;
    trn_fe_mid_request(ctx, w->mid_index);
  }

  /* End of the window, also when an early slip skips the last position */
  if (v >= last) {
    w->done = 1;
    w->done_index = n;
    trn_seq_sts_done(ctx);
  }
}

void trn_sts_sample(trn_ctx *ctx, int64_t n, int y_i, int y_q) {
  trn_sts_state *w = &ctx->sts;
  if (!w->running) return;
  w->ring_i[n & (TRN_STS_RING - 1)] = (int16_t)y_i;
  w->ring_q[n & (TRN_STS_RING - 1)] = (int16_t)y_q;
  w->last_index = n;

  if (w->placed && !w->done) trn_sts_window(ctx, n, y_i, y_q);
}

/* Place the window at the first SFD and catch up from the sample ring */
void trn_sts_sfd(trn_ctx *ctx, int64_t sfd_index, int peak_tap,
                 int slip_pending) {
  trn_sts_state *w = &ctx->sts;
  int64_t start;
  int64_t n;
  if (!w->running || w->placed) return;
  w->placed = 1;

  /* Spend the key and counter at the SFD */
  if (!ctx->sts_commit_since_arm) ctx->sts_fresh = 0;
  w->sfd_index = sfd_index;
  w->reference = sfd_index + peak_tap + slip_pending + 2 * w->spread + 1024;
  memset(w->tap_i, 0, sizeof(w->tap_i));
  memset(w->tap_q, 0, sizeof(w->tap_q));
  w->saturated = 0;
  w->drift_count = 0;
  w->drift_ref = 0;
  w->drift_sum = 0;

  start = w->reference - 128;
  if (start <= w->last_index - TRN_STS_RING) {
    fprintf(stderr, "trn_model: STS window start %lld is no longer in the sample ring\n",
            (long long)start);
    start = w->last_index - TRN_STS_RING + 1;
  }
  for (n = start; n <= w->last_index && !w->done; n++)
    trn_sts_window(ctx, n, w->ring_i[n & (TRN_STS_RING - 1)],
                   w->ring_q[n & (TRN_STS_RING - 1)]);
}

/* Count the drift events that fall within the paths of the pulses */
void trn_sts_drift(trn_ctx *ctx, int64_t index, int frac) {
  trn_sts_state *w = &ctx->sts;
  int64_t offset;
  if (!w->running || !w->placed) return;
  offset = index - w->reference;
  if (offset < 0 || offset > 16 * (int64_t)(w->pulses - 1)) return;
  if (w->drift_count == 0) w->drift_ref = frac;
  w->drift_sum += (uint32_t)frac;
  w->drift_count++;
}

/* Stop the window with the attempt */
void trn_sts_stop(trn_ctx *ctx) { ctx->sts.running = 0; }

int trn_sts_cir_i(trn_ctx *ctx, int tap) {
  return tap >= 0 && tap < TRN_STS_TAPS ? ctx->sts.tap_i[tap] : 0;
}

int trn_sts_cir_q(trn_ctx *ctx, int tap) {
  return tap >= 0 && tap < TRN_STS_TAPS ? ctx->sts.tap_q[tap] : 0;
}

int64_t trn_sts_query(trn_ctx *ctx, int item) {
  const trn_sts_state *w = &ctx->sts;
  switch (item) {
    case TRN_STS_PLACED:
      return w->placed;
    case TRN_STS_REFERENCE:
      return w->reference;
    case TRN_STS_DONE:
      return w->done;
    case TRN_STS_DONE_INDEX:
      return w->done_index;
    case TRN_STS_SATURATED:
      return w->saturated;
    case TRN_STS_MID_VALID:
      return w->mid_valid;
    case TRN_STS_MID_INDEX:
      return w->mid_index;
    case TRN_STS_TRACK_COUNT:
      return w->track_count;
    case TRN_STS_STALE:
      return !w->fresh;
    case TRN_STS_FRESH:
      return ctx->sts_fresh;
    case TRN_STS_ACCUMULATED:
      return w->accumulated;
    case TRN_STS_WINDOW:
      return w->done ? TRN_STS_WINDOW_FINAL
                     : (w->placed ? TRN_STS_WINDOW_PARTIAL : TRN_STS_WINDOW_KEPT);
    case TRN_STS_SLIPS_LATE:
      return w->late;
    case TRN_STS_SLIPS_EARLY:
      return w->early;
    case TRN_STS_ORIGIN:
      return w->origin;
    case TRN_STS_PATH_DISTANCE:
      return w->path_distance;
    case TRN_STS_PATH_TAP:
      return w->path_tap;
    default:
      return 0;
  }
}

int64_t trn_sts_track_event(trn_ctx *ctx, int number, int item) {
  const trn_sts_state *w = &ctx->sts;
  if (number < 0 || number >= w->track_count) return 0;
  if (item == 0) return w->track_index[number];
  return item == 1 ? w->track_re[number] : w->track_im[number];
}

/* Sequence unit alone, for the window cross-check */
void trn_unit_sts_arm(trn_ctx *ctx) {
  trn_arm(ctx, 0);
  ctx->unit_mode = 1;
  memset(&ctx->unit, 0, sizeof(ctx->unit));
}

void trn_unit_sts_sample(trn_ctx *ctx, int64_t n, int y_i, int y_q) {
  trn_sts_sample(ctx, n, y_i, y_q);
}

void trn_unit_sts_slip(trn_ctx *ctx, int64_t index, int late) {
  trn_sts_slip(ctx, index, late);
}

void trn_unit_sts_sfd(trn_ctx *ctx, int64_t sfd_index, int peak_tap,
                      int slip_pending) {
  trn_sts_sfd(ctx, sfd_index, peak_tap, slip_pending);
}

int trn_model_sts_path(const int32_t *sts_i, const int32_t *sts_q,
                       int64_t first, int frac, int64_t distance,
                       int path_limit, int path_mult, int *path_tap) {
  int64_t position = 64 * first + frac - distance;
  int64_t near;
  int64_t far;
  int64_t reference = 0;
  int j;
  int i;

  *path_tap = -1;
  if (distance < -(int64_t)path_limit) return 0;
  if (distance <= path_limit) return 1;
  if (path_mult == 0) return 0;

  /* The window is not periodic, so a timestamp outside it finds no path */
  if (position < 0 || position >= 64 * (TRN_STS_TAPS - 1)) return 0;
  j = (int)(position / 64);
  *path_tap = j;

  /* Compare the path taps with the taps of their rows 64 to 176 away */
  near = trn_model_fpt_magnitude(sts_i[j], sts_q[j]);
  far = trn_model_fpt_magnitude(sts_i[j + 1], sts_q[j + 1]);
  for (i = 4; i <= 11; i++) {
    int t = (j + 16 * i) % TRN_STS_TAPS;
    int u = (j + 1 + 16 * i) % TRN_STS_TAPS;
    reference += trn_model_fpt_magnitude(sts_i[t], sts_q[t]) +
                 trn_model_fpt_magnitude(sts_i[u], sts_q[u]);
  }
  return (near > far ? near : far) * 256 > (int64_t)path_mult * reference;
}

/* STS first path and cross-check, once both runs have come */
int trn_sts_check(trn_ctx *ctx) {
  trn_sts_state *w = &ctx->sts;
  const trn_cfg *c = &ctx->cfg;
  trn_fpt_state *f = &w->first;
  int back = c->fp_back < 255 ? c->fp_back : 255;
  int nonzero = 0;
  int j;
  int64_t edge;
  int64_t ts;
  int64_t distance;

  /* Run the preamble engine on the window, then rebuild the timestamp */
  trn_model_first_path(w->tap_i, w->tap_q, TRN_STS_TAPS, 0, c->fp_noise_mult,
                       c->fp_peak_frac, back, TRN_STS_NOISE_OFFSET,
                       TRN_STS_NOISE_LOG2, 0, 0, 2 * w->blocks, 0, f);
  edge = trn_sext(f->ts, 40) - 128 * (4 + 512);
  w->drift = trn_fpt_drift(w->drift_ref, w->drift_sum, w->drift_count);
  ts = (int64_t)ctx->pac.sfd_time + 64 * w->origin + edge + w->drift + c->ant_delay;
  f->ts = (uint64_t)ts & 0xFFFFFFFFFFull;

  /* Compare with the preamble first path */
  distance = trn_sext(f->ts - ctx->fpt.ts, 40);
  w->path_distance = distance;
  if (!w->fresh) return TRN_ERR_STS_QUALITY;
  if (w->pnr_min != 0 && f->pnr < w->pnr_min) return TRN_ERR_STS_QUALITY;
  for (j = 0; j < c->length; j++)
    if (c->code[j] != 0) nonzero++;
  if ((int64_t)f->amp * nonzero * 4 < (int64_t)w->amp_min * ctx->fpt.amp)
    return TRN_ERR_STS_QUALITY;
  if (!trn_model_sts_path(w->tap_i, w->tap_q, f->first, f->frac, distance,
                          w->path_limit, w->path_mult, &w->path_tap))
    return TRN_ERR_PATH_MISMATCH;
  return TRN_OK;
}
