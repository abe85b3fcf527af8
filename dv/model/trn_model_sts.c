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
