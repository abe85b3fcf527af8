/* Trnava-UWB model payload */

#include <string.h>

#include "trn_model_int.h"

/* CRC-16-CCITT, MSB first, no reflection and no final inversion */
static uint16_t trn_crc_step(uint16_t crc, int octet) {
  int bit;
  crc ^= (uint16_t)((octet & 0xFF) << 8);
  for (bit = 0; bit < 8; bit++)
    crc = (crc & 0x8000u) ? (uint16_t)((crc << 1) ^ TRN_PLD_CRC_POLY)
                          : (uint16_t)(crc << 1);
  return crc;
}

uint16_t trn_model_crc16(const uint8_t *octets, int count) {
  uint16_t crc = TRN_PLD_CRC_INIT;
  int k;
  for (k = 0; k < count; k++) crc = trn_crc_step(crc, octets[k]);
  return crc;
}

/* Reference decoder */

#define TRN_VIT_STATES 64
#define TRN_VIT_METRIC_MASK 1023u
#define TRN_VIT_OTHER_START 256u
#define TRN_VIT_BLOCK 16
#define TRN_VIT_FIRST_TRACE 63
#define TRN_VIT_TAIL 6

static int trn_parity(unsigned value) {
  value ^= value >> 4;
  value ^= value >> 2;
  value ^= value >> 1;
  return (int)(value & 1u);
}

/* Compare two 10-bit modulo metrics by the sign of their difference */
static int trn_vit_less(unsigned p, unsigned q) {
  return (int)((((p - q) & TRN_VIT_METRIC_MASK) >> 9) & 1u);
}

static int trn_vit_cost(int soft, int bit) { return bit ? soft + 8 : 7 - soft; }

/* Lowest-numbered state of smallest metric */
static int trn_vit_best(const unsigned *metric) {
  int best = 0;
  int n;
  for (n = 1; n < TRN_VIT_STATES; n++)
    if (trn_vit_less(metric[n], metric[best])) best = n;
  return best;
}

/* Follow the survivors back from state m after step S, keeping u[F] .. u[L] */
static void trn_vit_trace(const uint64_t *decision, int from_step, int state,
                          int first, int last, uint8_t *bits) {
  int t;
  for (t = from_step; t >= first; t--) {
    if (t <= last) bits[t] = (uint8_t)((state >> 5) & 1);
    if (t > first)
      state = 2 * (state & 31) + (int)((decision[t] >> state) & 1u);
  }
}

/* Run the trellis over steps 0 to last, tracing back block 0 and every block
   whose traceback step lies at or before end_step */
static void trn_vit_run(const int *soft_a, const int *soft_b, int last,
                        int end_step, uint64_t *decision, uint8_t *bits) {
  unsigned metric[TRN_VIT_STATES];
  unsigned next[TRN_VIT_STATES];
  int t;
  int n;

  for (n = 0; n < TRN_VIT_STATES; n++) metric[n] = n ? TRN_VIT_OTHER_START : 0u;

  for (t = 0; t <= last; t++) {
    decision[t] = 0;

    /* Add, compare and select for every state */
    for (n = 0; n < TRN_VIT_STATES; n++) {
      unsigned r0 = 2u * (unsigned)n;
      unsigned r1 = r0 + 1u;
      int pred = 2 * (n & 31);
      unsigned c0 = (metric[pred] +
                     (unsigned)(trn_vit_cost(soft_a[t], trn_parity(r0 & 0133u)) +
                                trn_vit_cost(soft_b[t], trn_parity(r0 & 0171u)))) &
                    TRN_VIT_METRIC_MASK;
      unsigned c1 = (metric[pred + 1] +
                     (unsigned)(trn_vit_cost(soft_a[t], trn_parity(r1 & 0133u)) +
                                trn_vit_cost(soft_b[t], trn_parity(r1 & 0171u)))) &
                    TRN_VIT_METRIC_MASK;
      int take_one = trn_vit_less(c1, c0);
      next[n] = take_one ? c1 : c0;
      if (take_one) decision[t] |= (uint64_t)1 << n;
    }
    memcpy(metric, next, sizeof(metric));

    /* Regular block traceback from the best state */
    if (t >= TRN_VIT_FIRST_TRACE && (t - TRN_VIT_FIRST_TRACE) % TRN_VIT_BLOCK == 0 &&
        (t == TRN_VIT_FIRST_TRACE || t <= end_step)) {
      int block = (t - TRN_VIT_FIRST_TRACE) / TRN_VIT_BLOCK;
      trn_vit_trace(decision, t, trn_vit_best(metric), TRN_VIT_BLOCK * block,
                    TRN_VIT_BLOCK * block + TRN_VIT_BLOCK - 1, bits);
    }
  }
}

int trn_model_viterbi(const int *soft_a, const int *soft_b, int steps,
                      int end_step, uint8_t *bits) {
  uint64_t decision[TRN_PLD_STEPS_MAX];
  int last = end_step > TRN_VIT_FIRST_TRACE ? end_step : TRN_VIT_FIRST_TRACE;
  int blocks;

  if (end_step < TRN_VIT_BLOCK + TRN_VIT_TAIL || last >= steps ||
      last >= TRN_PLD_STEPS_MAX)
    return -1;
  trn_vit_run(soft_a, soft_b, last, end_step, decision, bits);

  /* Final traceback from state zero at the end step */
  blocks = end_step < TRN_VIT_FIRST_TRACE + TRN_VIT_BLOCK
               ? 1
               : (end_step - TRN_VIT_FIRST_TRACE) / TRN_VIT_BLOCK + 1;
  trn_vit_trace(decision, end_step, 0, TRN_VIT_BLOCK * blocks,
                end_step - TRN_VIT_TAIL, bits);
  return end_step - TRN_VIT_TAIL + 1;
}

/* Payload unit */

void trn_pld_arm(trn_ctx *ctx) {
  trn_pld_state *p = &ctx->pld;
  uint32_t cfg = ctx->regs[TRN_REG_PLD_CFG >> 2];
  memset(p, 0, sizeof(*p));
  p->enabled = ctx->cfg.pld_en;
  p->running = p->enabled;
  p->burst_code = ctx->cfg.pld_burst > 4 ? 4 : ctx->cfg.pld_burst;
  p->burst = 1 << p->burst_code;
  p->trk_en = (int)trn_field(cfg, 0, 1);
  p->shift_cfg = (int)trn_field(cfg, 4, 4);
  p->crc_computed = TRN_PLD_CRC_INIT;
}

static int trn_bit_length(uint64_t value) {
  int length = 0;
  while (value) {
    length++;
    value >>= 1;
  }
  return length;
}

/* Form the finger weights from the final CIR once the preamble first path is known */
void trn_pld_fingers(trn_ctx *ctx) {
  trn_pld_state *p = &ctx->pld;
  const trn_cfg *c = &ctx->cfg;
  int period = c->period;
  int blocks = c->sts_blocks < 8 ? 8 : (c->sts_blocks > 32 ? 32 : c->sts_blocks);
  int64_t tap_i[TRN_PLD_FINGERS];
  int64_t tap_q[TRN_PLD_FINGERS];
  uint64_t bits = 0;
  int f;

  if (!p->running || p->fingers_valid) return;
  p->finger_first = (int)((((int64_t)(ctx->fpt.fp & 0xFFFF) + 32) >> 6) % period);
  p->finger_unwrapped = 4 * p->finger_first >= 3 * period ? p->finger_first - period
                                                           : p->finger_first;

  /* Scale the eight taps to 8-bit weights */
  for (f = 0; f < TRN_PLD_FINGERS; f++) {
    int tap = ((p->finger_first - TRN_PLD_FINGER_LEAD + f) % period + period) % period;
    tap_i[f] = ctx->pac.cir_i[tap];
    tap_q[f] = ctx->pac.cir_q[tap];
    bits |= (uint64_t)trn_abs64(tap_i[f]) | (uint64_t)trn_abs64(tap_q[f]);
  }
  p->weight_shift = trn_bit_length(bits) > 7 ? trn_bit_length(bits) - 7 : 0;
  p->energy = 0;
  for (f = 0; f < TRN_PLD_FINGERS; f++) {
    p->weight_re[f] = (int)trn_asr(tap_i[f], p->weight_shift);
    p->weight_im[f] = (int)trn_asr(tap_q[f], p->weight_shift);
    p->energy += (int64_t)p->weight_re[f] * p->weight_re[f] +
                 (int64_t)p->weight_im[f] * p->weight_im[f];
  }
  p->shift = p->shift_cfg + ((p->burst_code + trn_bit_length((uint64_t)p->energy)) >> 1);
  p->offset = 2 * (int64_t)c->spread + 2048 + 16 * 128 * (int64_t)blocks +
              p->finger_unwrapped - TRN_PLD_FINGER_LEAD;
  p->fingers_valid = 1;
}

void trn_pld_sfd(trn_ctx *ctx, int64_t sfd_index) {
  trn_pld_state *p = &ctx->pld;
  if (!p->running || p->sfd_seen) return;
  p->sfd_seen = 1;
  p->sfd_index = sfd_index;
}

void trn_pld_slip(trn_ctx *ctx, int64_t index, int late) {
  trn_pld_state *p = &ctx->pld;
  if (!p->running || p->slip_count >= TRN_PLD_SLIPS) return;
  p->slip_index[p->slip_count] = index;
  p->slip_late[p->slip_count] = late;
  p->slip_count++;
}

void trn_pld_stop(trn_ctx *ctx) { ctx->pld.running = 0; }

/* Send the error vector of a group, normalised to 31 bits */
static void trn_pld_track(trn_ctx *ctx, int64_t n) {
  trn_pld_state *p = &ctx->pld;
  int length = trn_bit_length((uint64_t)trn_abs64(p->group_re) |
                              (uint64_t)trn_abs64(p->group_im));
  int shift = 30 - length;
  int32_t re = (int32_t)(p->group_re * ((int64_t)1 << shift));
  int32_t im = (int32_t)(p->group_im * ((int64_t)1 << shift));
  if (p->track_count < TRN_PLD_TRACKS) {
    p->track_index[p->track_count] = n + TRN_EVENT_LEAD;
    p->track_re[p->track_count] = re;
    p->track_im[p->track_count] = im;
  }
  p->track_count++;
  p->last_track_index = n + TRN_EVENT_LEAD;
  trn_fe_track(ctx, n + TRN_EVENT_LEAD, re, im);
}

/* Tracking gate of a group of coded bits first .. last */
static int trn_pld_track_open(const trn_pld_state *p, int first, int last) {
  int steps = p->length_valid ? p->end_step + 1 : TRN_PLD_STEPS_MIN;
  if (last >= 2 * steps) return 0;
  if (last >= TRN_PLD_TRK_OPEN_BITS && first < TRN_PLD_TRK_RESUME_BIT) return 0;
  return 1;
}

/* Length octet from block 0, then the whole payload at its end step */
static void trn_pld_decode(trn_ctx *ctx, int step) {
  trn_pld_state *p = &ctx->pld;
  int soft_a[TRN_PLD_STEPS_MAX];
  int soft_b[TRN_PLD_STEPS_MAX];
  uint8_t bits[TRN_PLD_STEPS_MAX];
  uint64_t decision[TRN_PLD_STEPS_MAX];
  int count;
  int t;
  int k;

  for (t = 0; t <= step; t++) {
    soft_a[t] = p->soft[2 * t];
    soft_b[t] = p->soft[2 * t + 1];
  }

  /* Take the length octet when block 0 is released */
  if (!p->length_valid) {
    trn_vit_run(soft_a, soft_b, TRN_VIT_FIRST_TRACE, 0, decision, bits);
    p->length = 0;
    for (k = 0; k < 8; k++) p->length = (p->length << 1) | bits[k];
    p->length_valid = 1;
    if (p->length > TRN_PLD_LENGTH_MAX) {
      p->error = TRN_ERR_LENGTH;
      p->running = 0;
      trn_seq_pld_error(ctx, TRN_ERR_LENGTH);
      return;
    }
    p->end_step = 8 * (p->length + 3) + 5;
  }
  if (step < p->end_step) return;

  /* Decode every bit, then check the CRC over the length and data octets */
  count = trn_model_viterbi(soft_a, soft_b, step + 1, p->end_step, bits);
  p->running = 0;
  if (count < 0) return;
  p->crc_computed = TRN_PLD_CRC_INIT;
  p->crc_received = 0;
  for (k = 0; k < count / 8; k++) {
    int octet = 0;
    for (t = 0; t < 8; t++) octet = (octet << 1) | bits[8 * k + t];
    if (k >= 1 && k <= p->length) p->octets[k - 1] = (uint8_t)octet;
    if (k <= p->length)
      p->crc_computed = trn_crc_step(p->crc_computed, octet);
    else
      p->crc_received = (uint16_t)((p->crc_received << 8) | octet);
  }
  p->octets_seen = count / 8;
  if (p->crc_computed == p->crc_received) {
    p->done = 1;
    trn_seq_pld_done(ctx);
  } else {
    p->error = TRN_ERR_CRC;
    trn_seq_pld_error(ctx, TRN_ERR_CRC);
  }
}

/* Close coded bit i at its end sample n */
static void trn_pld_coded_bit(trn_ctx *ctx, int64_t n) {
  trn_pld_state *p = &ctx->pld;
  int i = p->coded;
  int group = (8 >> p->burst_code) > 1 ? (8 >> p->burst_code) : 1;
  int64_t value = trn_asr(p->z_re, p->shift);
  int decision = p->z_re >= 0 ? 1 : -1;

  p->soft[i] = (int8_t)trn_sat(value, -8, 7);

  /* Decision-directed error of the group */
  p->group_re += decision * p->z_re;
  p->group_im += decision * p->z_im;
  if ((i + 1) % group == 0) {
    if (p->trk_en && (p->group_re != 0 || p->group_im != 0) &&
        trn_pld_track_open(p, i + 1 - group, i))
      trn_pld_track(ctx, n);
    p->group_re = 0;
    p->group_im = 0;
  }
  p->z_re = 0;
  p->z_im = 0;
  p->coded++;

  /* Hand a trellis step to the decoder */
  if (i & 1) {
    int step = i >> 1;
    p->steps = step + 1;
    p->end_index = n;
    if (step == TRN_VIT_FIRST_TRACE || (p->length_valid && step >= p->end_step))
      trn_pld_decode(ctx, step);
    if (p->running && p->steps >= TRN_PLD_STEPS_MAX) p->running = 0;
  }
}

void trn_pld_sample(trn_ctx *ctx, int64_t n, int y_i, int y_q) {
  trn_pld_state *p = &ctx->pld;
  int dropped = 0;
  int64_t u;

  if (!p->running || !p->sfd_seen || !p->fingers_valid) return;

  /* Count the slips up to this sample */
  while (p->slip_next < p->slip_count && p->slip_index[p->slip_next] <= n) {
    int k = p->slip_next++;
    if (p->slip_index[k] < p->sfd_index) continue;
    if (p->slip_late[k]) {
      p->late++;
      if (p->slip_index[k] == n) dropped = 1;
    } else {
      p->early++;
    }
  }
  if (dropped) return;
  u = n - p->sfd_index - p->late + p->early - p->offset;

  /* End the coded bit, then add a finger sample */
  while (p->running && u >= 16 * (int64_t)p->burst * (p->coded + 1) - 8)
    trn_pld_coded_bit(ctx, n);
  if (!p->running || u < 0 || (u & 15) >= TRN_PLD_FINGERS) return;
  if (((u >> 4) >> p->burst_code) == p->coded) {
    int f = (int)(u & 15);
    p->z_re += (int64_t)y_i * p->weight_re[f] + (int64_t)y_q * p->weight_im[f];
    p->z_im += (int64_t)y_q * p->weight_re[f] - (int64_t)y_i * p->weight_im[f];
  }
}

int64_t trn_pld_track_event(trn_ctx *ctx, int number, int item) {
  const trn_pld_state *p = &ctx->pld;
  if (number < 0 || number >= p->track_count || number >= TRN_PLD_TRACKS) return 0;
  if (item == 0) return p->track_index[number];
  return item == 1 ? p->track_re[number] : p->track_im[number];
}

int trn_pld_soft(trn_ctx *ctx, int coded_bit) {
  if (coded_bit < 0 || coded_bit >= ctx->pld.coded) return 0;
  return ctx->pld.soft[coded_bit];
}

/* Payload fields of the report words */
void trn_pld_report(trn_ctx *ctx, uint32_t *words) {
  const trn_pld_state *p = &ctx->pld;
  if (!p->enabled || !p->length_valid) return;
  if (ctx->outcome != TRN_OK && ctx->outcome != TRN_ERR_LENGTH && ctx->outcome != TRN_ERR_CRC)
    return;
  words[15] |= (uint32_t)(p->length & 0xFF) << 16;
  if (ctx->outcome == TRN_OK && p->done)
    words[0] |= (uint32_t)(p->length & 0xFF) << 16;
}

/* Octets that follow the report of the last attempt */
static int trn_packet_octets(trn_ctx *ctx) {
  return (int)((ctx->report[0] >> 16) & 0xFFu);
}

int trn_packet_words(trn_ctx *ctx) {
  return TRN_REPORT_WORDS + (trn_packet_octets(ctx) + 3) / 4;
}

uint32_t trn_packet_word(trn_ctx *ctx, int k) {
  int first;
  int octets = trn_packet_octets(ctx);
  uint32_t word = 0;
  int j;
  if (k < 0 || k >= trn_packet_words(ctx)) return 0;
  if (k < TRN_REPORT_WORDS) return ctx->report[k];
  first = 4 * (k - TRN_REPORT_WORDS);
  for (j = 0; j < 4 && first + j < octets; j++)
    word |= (uint32_t)ctx->pld.octets[first + j] << (8 * j);
  return word;
}

int trn_packet_keep(trn_ctx *ctx, int k) {
  int octets = trn_packet_octets(ctx);
  int total = trn_packet_words(ctx);
  if (k < 0 || k >= total) return 0;
  if (k == total - 1 && k >= TRN_REPORT_WORDS && octets % 4 != 0)
    return (1 << (octets % 4)) - 1;
  return 0xF;
}

int64_t trn_pld_query(trn_ctx *ctx, int item) {
  const trn_pld_state *p = &ctx->pld;
  switch (item) {
    case TRN_PLD_ENABLED:
      return p->enabled;
    case TRN_PLD_LENGTH_VALID:
      return p->length_valid;
    case TRN_PLD_LENGTH:
      return p->length;
    case TRN_PLD_OCTETS_SEEN:
      return p->octets_seen;
    case TRN_PLD_CRC_RECEIVED:
      return p->crc_received;
    case TRN_PLD_CRC_COMPUTED:
      return p->crc_computed;
    case TRN_PLD_DONE:
      return p->done;
    case TRN_PLD_ERROR:
      return p->error;
    case TRN_PLD_FINGERS_VALID:
      return p->fingers_valid;
    case TRN_PLD_FINGER_FIRST:
      return p->finger_first;
    case TRN_PLD_SHIFT:
      return p->shift;
    case TRN_PLD_CODED_BITS:
      return p->coded;
    case TRN_PLD_STEPS:
      return p->steps;
    case TRN_PLD_TRACK_COUNT:
      return p->track_count;
    case TRN_PLD_END_INDEX:
      return p->end_index;
    case TRN_PLD_STATUS:
      return (p->length & 0xFF) | (p->length_valid << 8) | (p->done << 9) |
             ((p->error == TRN_ERR_LENGTH) << 10) | ((p->error == TRN_ERR_CRC) << 11) |
             (p->fingers_valid ? (int64_t)(p->shift & 0x1F) << 16 : 0);
    case TRN_PLD_SLIPS_LATE:
      return p->late;
    case TRN_PLD_SLIPS_EARLY:
      return p->early;
    default:
      return 0;
  }
}
