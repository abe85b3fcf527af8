/* Trnava-UWB receive reference model */

#ifndef TRN_MODEL_H
#define TRN_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef struct trn_ctx trn_ctx;

/* Context API */
trn_ctx *trn_new(void);
void trn_free(trn_ctx *ctx);
void trn_set_reg(trn_ctx *ctx, uint32_t addr, uint32_t value);
uint32_t trn_get_reg(trn_ctx *ctx, uint32_t addr);
void trn_arm(trn_ctx *ctx, uint64_t time0);
int trn_push(trn_ctx *ctx, int i0, int q0, int i1, int q1, int i2, int q2,
             int sync, uint64_t time);
/* Plant an uncorrectable CIR RAM word at committed tap `tap` for the attempt
   armed last. Every coherent or test pass read of that tap for matched filter
   output n or later ends the attempt with TRN_ERR_RAM. Call after trn_arm. */
void trn_ram_flip(trn_ctx *ctx, int tap, int64_t n);
int trn_done(trn_ctx *ctx);
uint32_t trn_report_word(trn_ctx *ctx, int k);
int trn_cir_i(trn_ctx *ctx, int tap);
int trn_cir_q(trn_ctx *ctx, int tap);
int trn_rf_gain(trn_ctx *ctx);

/* Attempt trace, for debugging and unit testbenches */
int64_t trn_trace(trn_ctx *ctx, int item);

enum trn_trace_item {
  TRN_TRACE_STATE = 0,
  TRN_TRACE_SAMPLES = 1,
  TRN_TRACE_DETECT_INDEX = 2,
  TRN_TRACE_PEAK_INDEX = 3,
  TRN_TRACE_CFO_FREQ = 4,
  TRN_TRACE_NCO_INDEX = 5,
  TRN_TRACE_COH_ORIGIN = 6,
  TRN_TRACE_SFD_INDEX = 7,
  TRN_TRACE_DONE_INDEX = 8,
  TRN_TRACE_PASSES = 9,
  TRN_TRACE_COMMITS = 10,
  TRN_TRACE_GAIN_STEPS = 11,
  TRN_TRACE_SEARCH_PASSES = 12,
  TRN_TRACE_PEAK_TAP = 13,
  TRN_TRACE_FREQ = 14,
  TRN_TRACE_SLIPS = 15,
  TRN_TRACE_CANDIDATES = 16,
  TRN_TRACE_RESTART_ORIGIN = 17,
  TRN_TRACE_ITEMS = 18
};

/* Detection candidates of the last attempt, in order. Only the first 64 are
   kept, while TRN_TRACE_CANDIDATES counts them all. */
int64_t trn_acq_candidate(trn_ctx *ctx, int number, int item);

enum trn_candidate_item {
  TRN_CAND_END_INDEX = 0,
  TRN_CAND_PEAK_INDEX = 1,
  TRN_CAND_PASS_NUMBER = 2,
  TRN_CAND_X_SUM = 3,
  TRN_CAND_W_SUM = 4,
  TRN_CAND_PASSED = 5,
  TRN_CAND_EVENT_INDEX = 6,
  TRN_CAND_ORIGIN = 7,
  TRN_CAND_STRONG = 8,
  TRN_CAND_REPLACED = 9,
  TRN_CAND_FOUND_CYCLE = 10,
  TRN_CAND_LEAVE_CYCLE = 11
};

/* acq_testing in push cycle `cycle` of the last attempt, from its candidate
   log */
int trn_acq_testing_at(trn_ctx *ctx, int64_t cycle);

/* Unit functions for unit testbenches */
int trn_model_mf(const int *code, int length, int s16, const int *x_i,
                 const int *x_q, int count, int *y_i, int *y_q);
int trn_model_mf_quarters(const int *code, int length, int s16,
                          const int *x_i, const int *x_q, int count,
                          int *quarter_i, int *quarter_q);
uint32_t trn_model_search_update(uint32_t sum, uint32_t mag, int leak_shift,
                                 int first, int *saturated);
void trn_model_coherent_update(int32_t committed_i, int32_t committed_q,
                               int32_t scale, int32_t mf_i, int32_t mf_q,
                               int first, int32_t *new_i, int32_t *new_q,
                               int *saturated);
uint64_t trn_model_secded_encode(uint64_t data);
int trn_model_secded_decode(uint64_t word, uint64_t *data);
int trn_model_thr_factor(int k, int n);
void trn_model_derotate(int gi, int gq, uint32_t phase, int *out_i,
                        int *out_q);
int trn_model_vector_angle(int32_t re, int32_t im);
int64_t trn_model_mid_sample(int64_t request, const int64_t *slip_index,
                             const int *slip_late, int count);
int trn_model_acq_angle(int64_t re, int64_t im);
int32_t trn_model_acq_pulse(int32_t before, int32_t centre, int32_t after);
int64_t trn_model_acq_lag_freq(const int32_t *w_i, const int32_t *w_q,
                               int symbols, uint32_t recip);
int trn_model_acq_vector(int64_t re, int64_t im, int64_t *x);
/* Preamble test of a strong candidate on w[2] .. w[N+1] and the quarter sum
   Zq with its energy Wq, giving the sums X and W that it compares. Returns 1
   when the candidate passes. */
int trn_model_acq_preamble(const int32_t *w_i, const int32_t *w_q,
                           int64_t zq_i, int64_t zq_q, int64_t wq, int symbols,
                           int64_t *x_sum, int64_t *w_sum);
/* Cycles from output t[N+1] on acq_mf_i to acq_detect, for its lane */
int trn_model_acq_detect_latency(int symbols, int lane);
int64_t trn_model_fpt_magnitude(int32_t tap_i, int32_t tap_q);
/* Cross-check of the STS and preamble timestamps, distance = STS - preamble,
   with the unwrapped STS first path and fraction. Returns 1 when accepted.
   path_tap gets the path tap j, or -1 when no path tap was compared. */
int trn_model_sts_path(const int32_t *sts_i, const int32_t *sts_q,
                       int64_t first, int frac, int64_t distance,
                       int path_limit, int path_mult, int *path_tap);

/* AES-128 and the STS polarities */
uint8_t trn_model_aes_sbox(uint8_t x);
void trn_model_aes128_expand(const uint8_t key[16], uint8_t round_keys[176]);
void trn_model_aes128(const uint8_t key[16], const uint8_t in[16],
                      uint8_t out[16]);
void trn_model_sts_counter(const uint8_t counter[16], uint32_t block,
                           uint8_t out[16]);
void trn_model_sts_polarities(const uint8_t key[16], const uint8_t counter[16],
                              int blocks, int8_t *polarity);

/* Payload CRC, reference decoder and the packet of the last attempt */
uint16_t trn_model_crc16(const uint8_t *octets, int count);
int trn_model_viterbi(const int *soft_a, const int *soft_b, int steps,
                      int end_step, uint8_t *bits);
int trn_packet_words(trn_ctx *ctx);
uint32_t trn_packet_word(trn_ctx *ctx, int k);
int trn_packet_keep(trn_ctx *ctx, int k);
int64_t trn_pld_query(trn_ctx *ctx, int item);
int trn_pld_soft(trn_ctx *ctx, int coded_bit);
int64_t trn_pld_track_event(trn_ctx *ctx, int number, int item);

enum trn_pld_item {
  TRN_PLD_ENABLED = 0,
  TRN_PLD_LENGTH_VALID = 1,
  TRN_PLD_LENGTH = 2,
  TRN_PLD_OCTETS_SEEN = 3,
  TRN_PLD_CRC_RECEIVED = 4,
  TRN_PLD_CRC_COMPUTED = 5,
  TRN_PLD_DONE = 6,
  TRN_PLD_ERROR = 7,
  TRN_PLD_FINGERS_VALID = 8,
  TRN_PLD_FINGER_FIRST = 9,
  TRN_PLD_SHIFT = 10,
  TRN_PLD_CODED_BITS = 11,
  TRN_PLD_STEPS = 12,
  TRN_PLD_TRACK_COUNT = 13,
  TRN_PLD_END_INDEX = 14,
  TRN_PLD_STATUS = 15,
  TRN_PLD_SLIPS_LATE = 16,
  TRN_PLD_SLIPS_EARLY = 17
};

/* Preamble first-path values of the last attempt */
int64_t trn_fpt_query(trn_ctx *ctx, int item);
enum trn_fpt_item {
  TRN_FPT_SFD_TIME = 0,
  TRN_FPT_SLIP_PENDING = 1,
  TRN_FPT_SYMBOLS = 2,
  TRN_FPT_PEAK = 3,
  TRN_FPT_NSUM = 4,
  TRN_FPT_EDGE = 5,
  TRN_FPT_FIRST = 6,
  TRN_FPT_FRAC = 7,
  TRN_FPT_DRIFT = 8
};
/* STS window of the last attempt that reached its SFD */
int trn_sts_cir_i(trn_ctx *ctx, int tap);
int trn_sts_cir_q(trn_ctx *ctx, int tap);
int64_t trn_sts_query(trn_ctx *ctx, int item);
int64_t trn_sts_track_event(trn_ctx *ctx, int number, int item);

enum trn_sts_item {
  TRN_STS_PLACED = 0,
  TRN_STS_REFERENCE = 1,
  TRN_STS_DONE = 2,
  TRN_STS_DONE_INDEX = 3,
  TRN_STS_SATURATED = 4,
  TRN_STS_MID_VALID = 5,
  TRN_STS_MID_INDEX = 6,
  TRN_STS_TRACK_COUNT = 7,
  TRN_STS_STALE = 8,
  TRN_STS_FRESH = 9,
  TRN_STS_ACCUMULATED = 10,
  TRN_STS_WINDOW = 11,
  TRN_STS_SLIPS_LATE = 12,
  TRN_STS_SLIPS_EARLY = 13,
  TRN_STS_ORIGIN = 14,
  TRN_STS_PATH_DISTANCE = 15,
  TRN_STS_PATH_TAP = 16
};

/* Sequence unit alone, indices relative to seq_arm_index */
void trn_unit_sts_arm(trn_ctx *ctx);
void trn_unit_sts_sample(trn_ctx *ctx, int64_t n, int y_i, int y_q);
void trn_unit_sts_slip(trn_ctx *ctx, int64_t index, int late);
void trn_unit_sts_sfd(trn_ctx *ctx, int64_t sfd_index, int peak_tap,
                      int slip_pending);

/* Window contents after the last attempt */
enum trn_sts_window_state {
  TRN_STS_WINDOW_KEPT = 0,
  TRN_STS_WINDOW_PARTIAL = 1,
  TRN_STS_WINDOW_FINAL = 2
};

/* Accumulator alone, indices relative to seq_arm_index */
void trn_unit_pac_arm(trn_ctx *ctx);
void trn_unit_pac_output(trn_ctx *ctx, int64_t index, int y_i, int y_q,
                         uint32_t mag, uint64_t time);
void trn_unit_pac_coh_start(trn_ctx *ctx, int64_t origin, int strong);
void trn_unit_pac_tag(trn_ctx *ctx, int64_t index, int ratio);
void trn_unit_pac_slip(trn_ctx *ctx, int64_t index, int late);
void trn_unit_pac_srch_restart(trn_ctx *ctx, int64_t origin);
int64_t trn_unit_pac_query(trn_ctx *ctx, int item);
int trn_unit_pac_tap(trn_ctx *ctx, int tap, int quadrature);

/* Search detector alone on returned sums, after trn_arm */
int trn_unit_acq_sum(trn_ctx *ctx, int64_t index, int position, uint32_t sum);
void trn_unit_acq_tag(trn_ctx *ctx, int64_t index, int ratio);
/* Matched filter output n for the carrier estimate of a candidate, with its
   four quarter sums (NULL for zero) */
void trn_unit_acq_output(trn_ctx *ctx, int64_t index, int y_i, int y_q,
                         const int *quarter_i, const int *quarter_q);
int64_t trn_unit_acq_query(trn_ctx *ctx, int item);

enum trn_unit_item {
  TRN_UNIT_SEARCH_SUM = 0,
  TRN_UNIT_SEARCH_POSITION = 1,
  TRN_UNIT_SFD = 2,
  TRN_UNIT_SFD_INDEX = 3,
  TRN_UNIT_SFD_TIME = 4,
  TRN_UNIT_DONE = 5,
  TRN_UNIT_ERROR = 6,
  TRN_UNIT_PEAK_TAP = 7,
  TRN_UNIT_SYMBOLS = 8,
  TRN_UNIT_SLIPS = 9,
  TRN_UNIT_SLIP_PENDING = 10,
  TRN_UNIT_SATURATED = 11,
  TRN_UNIT_TRACK_COUNT = 12,
  TRN_UNIT_TRACK_INDEX = 13,
  TRN_UNIT_TRACK_RE = 14,
  TRN_UNIT_TRACK_IM = 15,
  TRN_UNIT_FREEZE_INDEX = 16,
  TRN_UNIT_PASSES = 17,
  TRN_UNIT_REJECTS = 18,
  TRN_UNIT_SCALE = 19,
  TRN_UNIT_ACQ_PASSES = 20,
  TRN_UNIT_ACQ_FLOOR = 21,
  TRN_UNIT_ACQ_THRESHOLD = 22,
  TRN_UNIT_ACQ_CONFIRM = 23,
  TRN_UNIT_ACQ_DETECTED = 24,
  TRN_UNIT_ACQ_PEAK_INDEX = 25,
  TRN_UNIT_ACQ_NUMBER = 26,
  TRN_UNIT_ACQ_CANDIDATE = 27,
  TRN_UNIT_ACQ_RESUME = 28
};

/* DPI functions, one default context */
void trn_model_set_reg(unsigned int addr, unsigned int value);
void trn_model_arm(unsigned long long time0);
int trn_model_push(char i0, char q0, char i1, char q1, char i2, char q2,
                   unsigned char sync, unsigned long long time);
unsigned int trn_model_report_word(int k);
int trn_model_cir_i(int tap);
int trn_model_cir_q(int tap);
int trn_model_rf_gain(void);
int trn_model_done(void);
int trn_model_sts_cir_i(int tap);
int trn_model_sts_cir_q(int tap);
long long trn_model_sts_query(int item);
unsigned int trn_model_aes_word(unsigned int key0, unsigned int key1,
                                unsigned int key2, unsigned int key3,
                                unsigned int in0, unsigned int in1,
                                unsigned int in2, unsigned int in3, int word);
long long trn_model_trace(int item);
long long trn_model_acq_candidate(int number, int item);
int trn_model_acq_testing(long long cycle);
int trn_model_packet_words(void);
unsigned int trn_model_packet_word(int k);
int trn_model_packet_keep(int k);
long long trn_model_pld_query(int item);
int trn_model_pld_soft(int coded_bit);
long long trn_model_pld_track_event(int number, int item);
void trn_model_vit_clear(void);
void trn_model_vit_pair(int soft_a, int soft_b);
int trn_model_vit_decode(int end_step);
int trn_model_vit_bit(int t);

#ifdef __cplusplus
}
#endif

#endif
