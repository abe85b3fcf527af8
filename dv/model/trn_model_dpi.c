/* Trnava-UWB model DPI entry points */

#include <stddef.h>

#include "trn_model.h"
#include "trn_model_int.h"

static trn_ctx *trn_default;

/* Create the default context on first use */
static trn_ctx *trn_dpi_ctx(void) {
  if (!trn_default) trn_default = trn_new();
  return trn_default;
}

void trn_model_set_reg(unsigned int addr, unsigned int value) {
  trn_set_reg(trn_dpi_ctx(), addr, value);
}

void trn_model_arm(unsigned long long time0) { trn_arm(trn_dpi_ctx(), time0); }

int trn_model_push(char i0, char q0, char i1, char q1, char i2, char q2,
                   unsigned char sync, unsigned long long time) {
  return trn_push(trn_dpi_ctx(), i0, q0, i1, q1, i2, q2, sync & 1, time);
}

void trn_model_ram_flip(int tap, long long n) { trn_ram_flip(trn_dpi_ctx(), tap, n); }

unsigned int trn_model_report_word(int k) {
  return trn_report_word(trn_dpi_ctx(), k);
}

int trn_model_cir_i(int tap) { return trn_cir_i(trn_dpi_ctx(), tap); }

int trn_model_cir_q(int tap) { return trn_cir_q(trn_dpi_ctx(), tap); }

int trn_model_rf_gain(void) { return trn_rf_gain(trn_dpi_ctx()); }

int trn_model_done(void) { return trn_done(trn_dpi_ctx()); }

int trn_model_sts_cir_i(int tap) { return trn_sts_cir_i(trn_dpi_ctx(), tap); }

int trn_model_sts_cir_q(int tap) { return trn_sts_cir_q(trn_dpi_ctx(), tap); }

long long trn_model_sts_query(int item) {
  return (long long)trn_sts_query(trn_dpi_ctx(), item);
}

/* One ciphertext word of AES-128, words as in STS_KEY0 to STS_KEY3 */
unsigned int trn_model_aes_word(unsigned int key0, unsigned int key1,
                                unsigned int key2, unsigned int key3,
                                unsigned int in0, unsigned int in1,
                                unsigned int in2, unsigned int in3, int word) {
  uint32_t key_words[4];
  uint32_t in_words[4];
  uint8_t key[16];
  uint8_t in[16];
  uint8_t out[16];
  const uint8_t *bytes;
  key_words[0] = key0;
  key_words[1] = key1;
  key_words[2] = key2;
  key_words[3] = key3;
  in_words[0] = in0;
  in_words[1] = in1;
  in_words[2] = in2;
  in_words[3] = in3;
  trn_sts_bytes(key_words, key);
  trn_sts_bytes(in_words, in);
  trn_model_aes128(key, in, out);
  bytes = out + 4 * (word & 3);
  return ((unsigned int)bytes[0] << 24) | ((unsigned int)bytes[1] << 16) |
         ((unsigned int)bytes[2] << 8) | (unsigned int)bytes[3];
}

long long trn_model_trace(int item) {
  return (long long)trn_trace(trn_dpi_ctx(), item);
}

long long trn_model_acq_candidate(int number, int item) {
  return (long long)trn_acq_candidate(trn_dpi_ctx(), number, item);
}

int trn_model_acq_testing(long long cycle) {
  return trn_acq_testing_at(trn_dpi_ctx(), (int64_t)cycle);
}

int trn_model_packet_words(void) { return trn_packet_words(trn_dpi_ctx()); }

unsigned int trn_model_packet_word(int k) {
  return trn_packet_word(trn_dpi_ctx(), k);
}

int trn_model_packet_keep(int k) { return trn_packet_keep(trn_dpi_ctx(), k); }

long long trn_model_fpt_query(int item) {
  return (long long)trn_fpt_query(trn_dpi_ctx(), item);
}

long long trn_model_pld_query(int item) {
  return (long long)trn_pld_query(trn_dpi_ctx(), item);
}

int trn_model_pld_soft(int coded_bit) { return trn_pld_soft(trn_dpi_ctx(), coded_bit); }

long long trn_model_pld_track_event(int number, int item) {
  return (long long)trn_pld_track_event(trn_dpi_ctx(), number, item);
}

/* Reference decoder on soft pairs handed over one at a time */
static int trn_vit_soft_a[TRN_PLD_STEPS_MAX];
static int trn_vit_soft_b[TRN_PLD_STEPS_MAX];
static int trn_vit_steps;
static uint8_t trn_vit_bits[TRN_PLD_STEPS_MAX];
static int trn_vit_count;

void trn_model_vit_clear(void) {
  trn_vit_steps = 0;
  trn_vit_count = 0;
}

void trn_model_vit_pair(int soft_a, int soft_b) {
  if (trn_vit_steps >= TRN_PLD_STEPS_MAX) return;
  trn_vit_soft_a[trn_vit_steps] = soft_a;
  trn_vit_soft_b[trn_vit_steps] = soft_b;
  trn_vit_steps++;
}

int trn_model_vit_decode(int end_step) {
  trn_vit_count = trn_model_viterbi(trn_vit_soft_a, trn_vit_soft_b, trn_vit_steps,
                                    end_step, trn_vit_bits);
  return trn_vit_count;
}

int trn_model_vit_bit(int t) {
  if (t < 0 || t >= trn_vit_count) return -1;
  return trn_vit_bits[t];
}
