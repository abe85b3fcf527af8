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

void trn_pld_arm(trn_ctx *ctx) {
  trn_pld_state *p = &ctx->pld;
  memset(p, 0, sizeof(*p));
  p->enabled = ctx->cfg.pld_en;
  p->burst = 1 << (ctx->cfg.pld_burst > 4 ? 4 : ctx->cfg.pld_burst);
  p->crc_computed = TRN_PLD_CRC_INIT;
}

/* Take one decoded octet: length, data, then the two CRC octets */
void trn_pld_octet(trn_ctx *ctx, int octet) {
  trn_pld_state *p = &ctx->pld;
  int position = p->octets_seen;
  if (p->done || p->error) return;
  octet &= 0xFF;
  p->octets_seen++;

  /* Check the length octet */
  if (position == 0) {
    p->length = octet;
    p->length_valid = 1;
    p->crc_computed = trn_crc_step(p->crc_computed, octet);
    if (octet > TRN_PLD_LENGTH_MAX) p->error = TRN_ERR_LENGTH;
    return;
  }

  /* Store data octets under the CRC */
  if (position <= p->length) {
    p->octets[position - 1] = (uint8_t)octet;
    p->crc_computed = trn_crc_step(p->crc_computed, octet);
    return;
  }

  /* Compare the received CRC, high octet first */
  if (position == p->length + 1) {
    p->crc_received = (uint16_t)(octet << 8);
    return;
  }
  p->crc_received |= (uint16_t)octet;
  if (p->crc_received == p->crc_computed)
    p->done = 1;
  else
    p->error = TRN_ERR_CRC;
}

/* Payload fields of the report words */
void trn_pld_report(trn_ctx *ctx, uint32_t *words) {
  const trn_pld_state *p = &ctx->pld;
  int outcome = ctx->outcome;
  if (!p->enabled || !p->length_valid) return;
  if (outcome != TRN_OK && outcome != TRN_ERR_LENGTH && outcome != TRN_ERR_CRC)
    return;
  words[15] |= (uint32_t)(p->length & 0xFF) << 16;
  if (outcome == TRN_OK && p->done)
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
    default:
      return 0;
  }
}
