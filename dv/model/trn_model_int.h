/* Trnava-UWB model internals */

#ifndef TRN_MODEL_INT_H
#define TRN_MODEL_INT_H

#include <stdint.h>
#include <stdio.h>

#include "trn_model.h"

#define TRN_LANES 3
#define TRN_P_MAX 1024
#define TRN_L_MAX 127
#define TRN_REG_WORDS 64
#define TRN_REPORT_WORDS 16
#define TRN_ARM_LAT 8
#define TRN_AGC_LAT 6
#define TRN_FE_LAT 12
#define TRN_MF_LAT 6
#define TRN_EVENT_LEAD 384
#define TRN_NCO_LEAD 768
#define TRN_ACQ_PRE_RATIO 274
#define TRN_ACQ_PRE_W_MIN 1024
#define TRN_ACQ_SPAN 16
#define TRN_ACQ_STRONG 4
#define TRN_ACQ_RETURN_LAT 10
#define TRN_ACQ_CANDIDATE_LAT 4
#define TRN_ACQ_RESTART_GAP 256
#define TRN_ACQ_TESTS 16
#define TRN_ACQ_CANDIDATE_LOG 64
#define TRN_ACQ_FLOOR_MIN 64
#define TRN_ACQ_UNITY_RATIO 16384
#define TRN_ACQ_CLIP 16
#define TRN_ACQ_PULSE_DELAY 4
#define TRN_ACQ_OUT_RING 8
#define TRN_FE_RECENT_SLIPS 8
#define TRN_ACQ_THR_PASSES 63
#define TRN_PAC_PEAK_SYMBOLS 4
#define TRN_TIME_RING 16384
#define TRN_X_RING 2048

/* Outcome codes */
#define TRN_OK 0
#define TRN_ERR_ACQ_TIMEOUT 1
#define TRN_ERR_SFD_TIMEOUT 2
#define TRN_ERR_FALSE_SFD 3
#define TRN_ERR_RAM 4
#define TRN_ERR_STS_QUALITY 5
#define TRN_ERR_PATH_MISMATCH 6
#define TRN_ERR_LENGTH 7
#define TRN_ERR_CRC 8
#define TRN_ERR_CIR_HELD 9
#define TRN_ERR_ABORTED 10
#define TRN_ERR_PRE_QUALITY 11

/* Sequencer states */
#define TRN_ST_IDLE 0
#define TRN_ST_SEARCH 1
#define TRN_ST_CFO 2
#define TRN_ST_ACCUM 3
#define TRN_ST_STS 4
#define TRN_ST_PAYLOAD 5
#define TRN_ST_REPORT 6
#define TRN_ST_HOLD 7

/* Accumulator modes */
#define TRN_MODE_OFF 0
#define TRN_MODE_SEARCH 1
#define TRN_MODE_COHERENT 2
#define TRN_MODE_FROZEN 3

/* Register word offsets */
#define TRN_REG_ID 0x000
#define TRN_REG_CTRL 0x004
#define TRN_REG_FRAME 0x014
#define TRN_REG_SFD_PATTERN 0x018
#define TRN_REG_CODE0 0x020
#define TRN_REG_FE_DC 0x040
#define TRN_REG_FE_GAIN 0x044
#define TRN_REG_AGC_CFG 0x048
#define TRN_REG_AGC_TARGET 0x04C
#define TRN_REG_AGC_TIMING 0x050
#define TRN_REG_NCO_FREQ 0x054
#define TRN_REG_TRK_CFG 0x058
#define TRN_REG_DRIFT_RATIO 0x05C
#define TRN_REG_ACQ_CFG 0x060
#define TRN_REG_ACQ_THRESH 0x064
#define TRN_REG_ACQ_TIMEOUT 0x068
#define TRN_REG_RECIP_P 0x06C
#define TRN_REG_SFD_CFG 0x070
#define TRN_REG_SFD_THRESH 0x074
#define TRN_REG_FP_CFG 0x078
#define TRN_REG_FP_NOISE 0x07C
#define TRN_REG_ANT_DELAY 0x080
#define TRN_REG_STS_LIMITS 0x084
#define TRN_REG_PATH_LIMIT 0x088
#define TRN_REG_FP_QUALITY 0x08C
#define TRN_REG_TRK_STEP 0x0B8
#define TRN_REG_TRK_LIMIT 0x0BC
#define TRN_REG_STS_KEY0 0x090
#define TRN_REG_STS_COUNTER0 0x0A0
#define TRN_REG_STS_COMMIT 0x0B0
#define TRN_REG_STS_CFG 0x0B4
#define TRN_REG_PLD_CFG 0x0D4
#define TRN_REG_STS_STATUS 0x0FC

/* Latched configuration */
typedef struct {
  int code[TRN_L_MAX];
  int length;
  int s16;
  int spread;
  int period;
  int sfd16;
  int sfd_count;
  int sfd_pattern[16];
  int sts_blocks;
  int pld_en;
  int pld_burst;

  int dc_en;
  int dc_shift;
  int dgain;

  int agc_en;
  int agc_win_log2;
  int agc_step;
  int agc_init_gain;
  int agc_target_lo;
  int agc_target_hi;
  int agc_sat_max;
  int agc_holdoff;
  int agc_settle;

  int32_t nco_freq;
  int trk_en;
  int trk_kp_shift;
  int trk_ki_shift;
  int drift_en;
  int drift_ratio;
  int trk_kp_start;
  int trk_ki_start;
  int trk_events;
  int trk_limit;

  int acq_mag_shift;
  int acq_leak_shift;
  int acq_confirm;
  int acq_cfo_symbols;
  int acq_thr;
  uint32_t acq_timeout;
  int recip_p;

  int sfd_timeout;
  int sfd_mismatch_max;
  int sfd_plus;
  int sfd_corr;
  int sfd_false;

  int fp_noise_mult;
  int fp_peak_frac;
  int fp_back;
  int fp_noise_offset;
  int fp_noise_log2;
  int32_t ant_delay;
  int fp_pnr_min;

  int auto_rearm;
  int cir_hold;
} trn_cfg;

typedef struct {
  int32_t dc_i;
  int32_t dc_q;

  int gain;
  int gain_next;
  int gain_pending;
  int64_t gain_change_cycle;
  int win_log2;
  int64_t win_start;
  int64_t win_end;
  int64_t agc_sum;
  int agc_hits;
  int agc_clips;
  int64_t freeze_index;
  int gain_steps;
  int sat_windows;

  uint32_t phase;
  int32_t freq;
  int32_t freq_of_sample;
  int load_pending;
  int64_t load_index;
  int32_t load_freq;
  int64_t track_index[4];
  int32_t track_dp[4];
  int32_t track_df[4];
  int track_count;
  int track_events;
  int32_t track_correction;
  int mid_pending;
  int64_t mid_index;
  int64_t mid_sample;
  int mid_valid;
  int mid_phase;
  int64_t recent_slip_index[TRN_FE_RECENT_SLIPS];
  int recent_slip_late[TRN_FE_RECENT_SLIPS];
  int recent_slips;

  int drift_active;
  int drift_start;
  int64_t drift;

  int pass_active;
  int64_t pass_start;
  int64_t pass_origin;
  int64_t slip_index[8];
  int slip_late[8];
  int slip_count;
} trn_fe_state;

typedef struct {
  int64_t end_index;
  int64_t peak_index;
  int pass_number;
  int64_t x_sum;
  int64_t w_sum;
  int passed;
  int64_t event_index;
  int64_t origin;
  int strong;
  int replaced;
  int64_t found_cycle;
  int64_t leave_cycle;
} trn_acq_candidate_record;

typedef struct {
  int16_t x_i[TRN_X_RING];
  int16_t x_q[TRN_X_RING];
  int taps;
  int tap_delay[TRN_L_MAX];
  int tap_sign[TRN_L_MAX];
  int tap_quarter[TRN_L_MAX];
  int leak;
  int symbols;

  int32_t out_i[TRN_ACQ_OUT_RING];
  int32_t out_q[TRN_ACQ_OUT_RING];
  int64_t out_index[TRN_ACQ_OUT_RING];

  int pass_open;
  int pass_number;
  int pass_blocked;
  int64_t pass_first_index;
  int restart_pending;
  int restart_seen;
  int restart_number;
  int64_t restart_from;
  int64_t restart_at;
  uint32_t pass_max;
  int pass_max_position;
  int64_t pass_max_index;
  uint64_t pass_sum;
  uint64_t floor_prev;
  uint64_t floor_prev2;
  uint64_t threshold;
  int search_pass;
  int confirm;
  int prev_position;

  int candidate;
  int candidate_passes;
  int candidate_position;
  int strong;
  trn_acq_candidate_record current;
  int search_restart_open;
  int64_t search_resume;
  int candidates;
  trn_acq_candidate_record log[TRN_ACQ_CANDIDATE_LOG];

  /* Cycles under test, first and last, oldest first */
  int64_t test_first[TRN_ACQ_TESTS];
  int64_t test_last[TRN_ACQ_TESTS];
  int test_head;
  int test_count;
  int fail_pending;
  int64_t leave_cycle;

  int detected;
  int64_t detect_index;
  int64_t peak_index;
  int64_t zq_i;
  int64_t zq_q;
  int64_t wq;
  int32_t cap_i[17];
  int32_t cap_q[17];
  int detect_pending;
  int64_t detect_cycle;
  int cfo_pending;
  int cfo_done;
  int32_t cfo_freq;
  int64_t nco_index;
  int64_t coh_origin;
} trn_acq_state;

#define TRN_PAC_TAGS 64
#define TRN_PAC_SLIPS 2

typedef struct {
  int mode;
  uint32_t search_sum[TRN_P_MAX];
  int64_t search_origin;
  int64_t search_end;

  int32_t cir_i[TRN_P_MAX];
  int32_t cir_q[TRN_P_MAX];
  int32_t new_i[TRN_P_MAX];
  int32_t new_q[TRN_P_MAX];
  int commits;
  int committed_in_attempt;
  int passes;
  int64_t origin;
  int64_t pass_start;
  int64_t pass_boundary;
  int pass_number;
  int64_t scale;
  int slip_pending;
  int slips;
  int saturated;
  int pass_saturated;
  int peak_tap;
  int64_t m_re;
  int64_t m_im;
  uint64_t e_c;

  int64_t tag_index[TRN_PAC_TAGS];
  int tag_ratio[TRN_PAC_TAGS];
  int tag_count;
  int64_t slip_index[TRN_PAC_SLIPS];
  int slip_late[TRN_PAC_SLIPS];
  int slip_count;

  int level_due;
  int band_count;
  int test_passes;
  int64_t test_sum;
  int test_count;
  int prev_level;
  int level_m;
  int slip_before_test;
  int gain_erased;
  int commits_at_start;
  int64_t drift_event_index;
  int drift_event_frac;
  int drift_event_valid;
  int drift_frac;
  int drift_ref;
  uint32_t drift_sum;

  int history_r[16];
  int history_d[16];
  int history_erased[16];
  int history_count;
  int strong;
  int counted;
  int sfd_found;
  int sfd_pass;
  int64_t sfd_index;
  uint64_t sfd_time;
  int freeze_sent;
  int rejects;
  int done;
  int32_t done_freq;
  int done_peak_tap;
  int done_symbols;
  int done_slip_pending;

  int ram_flip_valid;
  int ram_flip_tap;
  int64_t ram_flip_index;
} trn_pac_state;

typedef struct {
  int done;
  int error;
  int drift;
  int mid_phase;
  uint64_t ts;
  int fp;
  int pnr;
  int32_t tap_i;
  int32_t tap_q;
  int amp;
  int peak;
  int64_t nsum;
  int64_t edge;
  int64_t first;
  int frac;
} trn_fpt_state;

#define TRN_STS_TAPS 256
#define TRN_STS_NOISE_OFFSET 128
#define TRN_STS_NOISE_LOG2 6
#define TRN_STS_PULSES_MAX 4096
#define TRN_STS_SLIPS 512
#define TRN_STS_RING 2048
#define TRN_STS_TRACKS 32

typedef struct {
  uint8_t key[16];
  uint8_t counter[16];
  int fresh;
  int trk_en;
  int spread;
  int blocks;
  int pulses;
  int8_t polarity[TRN_STS_PULSES_MAX];

  int running;
  int placed;
  int64_t sfd_index;
  int64_t reference;
  int64_t slip_index[TRN_STS_SLIPS];
  int slip_late[TRN_STS_SLIPS];
  int slip_count;
  int slip_next;
  int late;
  int early;
  int64_t last_index;
  int16_t ring_i[TRN_STS_RING];
  int16_t ring_q[TRN_STS_RING];

  int32_t tap_i[TRN_STS_TAPS];
  int32_t tap_q[TRN_STS_TAPS];
  int saturated;
  int done;
  int64_t done_index;
  int accumulated;

  int block;
  int64_t block_re;
  int64_t block_im;
  int64_t run_re;
  int64_t run_im;
  int track_count;
  int64_t track_index[TRN_STS_TRACKS];
  int32_t track_re[TRN_STS_TRACKS];
  int32_t track_im[TRN_STS_TRACKS];

  int mid_valid;
  int64_t mid_index;
  int origin_valid;
  int drift_count;
  int drift_ref;
  uint32_t drift_sum;
  int drift;
  int64_t origin;

  int pnr_min;
  int amp_min;
  int path_limit;
  int path_mult;
  int path_tap;
  int64_t path_distance;
  trn_fpt_state first;
} trn_sts_state;

#define TRN_PLD_LENGTH_MAX 127
#define TRN_PLD_CRC_INIT 0xFFFFu
#define TRN_PLD_CRC_POLY 0x1021u
#define TRN_PLD_FINGERS 8
#define TRN_PLD_FINGER_LEAD 2
#define TRN_PLD_STEPS_MAX 1152
#define TRN_PLD_STEPS_MIN 30
#define TRN_PLD_BLOCK0_STEP 63
#define TRN_PLD_SLIPS 512
#define TRN_PLD_TRK_OPEN_BITS 60
#define TRN_PLD_TRK_RESUME_BIT 160
#define TRN_PLD_TRACKS 2100

typedef struct {
  int enabled;
  int running;
  int burst_code;
  int burst;
  int shift_cfg;
  int trk_en;

  /* Fingers */
  int fingers_valid;
  int finger_first;
  int finger_unwrapped;
  int weight_re[TRN_PLD_FINGERS];
  int weight_im[TRN_PLD_FINGERS];
  int weight_shift;
  int64_t energy;
  int shift;

  /* Pulse positions */
  int sfd_seen;
  int64_t sfd_index;
  int64_t offset;
  int64_t slip_index[TRN_PLD_SLIPS];
  int slip_late[TRN_PLD_SLIPS];
  int slip_count;
  int slip_next;
  int late;
  int early;

  /* Coded bits and steps */
  int coded;
  int64_t z_re;
  int64_t z_im;
  int8_t soft[2 * TRN_PLD_STEPS_MAX];
  int steps;
  int64_t group_re;
  int64_t group_im;
  int track_count;
  int64_t last_track_index;
  int64_t track_index[TRN_PLD_TRACKS];
  int32_t track_re[TRN_PLD_TRACKS];
  int32_t track_im[TRN_PLD_TRACKS];

  /* Decoded octets */
  int length_valid;
  int length;
  int end_step;
  int octets_seen;
  uint8_t octets[TRN_PLD_LENGTH_MAX];
  uint16_t crc_received;
  uint16_t crc_computed;
  int done;
  int error;
  int sts_passed;
  int64_t end_index;
} trn_pld_state;

typedef struct {
  int track_count;
  int64_t track_index;
  int32_t track_re;
  int32_t track_im;
  int64_t freeze_index;
  int sfd;
  int done;
  int error;
  int64_t last_sum;
  int last_position;
} trn_unit_state;

struct trn_ctx {
  int debug;
  int unit_mode;
  trn_unit_state unit;
  uint32_t regs[TRN_REG_WORDS];
  trn_cfg cfg;
  uint32_t attempts;
  uint32_t attempt_number;
  int armed;
  int finished;
  int state;
  int end_state;
  int outcome;
  int cir_held;
  uint64_t time0;
  int64_t cycle;
  int64_t index;
  int sync_seen;
  int started;
  uint64_t times[TRN_TIME_RING];

  trn_fe_state fe;
  trn_acq_state acq;
  trn_pac_state pac;
  trn_fpt_state fpt;
  trn_sts_state sts;
  int sts_fresh;
  int sts_commit_since_arm;
  trn_pld_state pld;

  uint32_t report[TRN_REPORT_WORDS];
  int32_t out_cir_i[TRN_P_MAX];
  int32_t out_cir_q[TRN_P_MAX];
  int out_cir_taps;

  int64_t trace[TRN_TRACE_ITEMS];
};

/* Fixed-point helpers */
static inline int64_t trn_asr(int64_t value, int shift) {
  if (shift <= 0) return value;
  if (shift >= 63) return value < 0 ? -1 : 0;
  return value >= 0 ? value >> shift : ~((~value) >> shift);
}

static inline int64_t trn_sat(int64_t value, int64_t low, int64_t high) {
  return value < low ? low : (value > high ? high : value);
}

static inline int64_t trn_sext(uint64_t value, int bits) {
  uint64_t sign = (uint64_t)1 << (bits - 1);
  uint64_t mask = (bits >= 64) ? ~(uint64_t)0 : (((uint64_t)1 << bits) - 1);
  value &= mask;
  return (int64_t)((value ^ sign) - sign);
}

static inline int64_t trn_abs64(int64_t value) { return value < 0 ? -value : value; }

static inline uint32_t trn_field(uint32_t reg, int lsb, int width) {
  return (reg >> lsb) & ((width >= 32) ? 0xFFFFFFFFu : ((1u << width) - 1u));
}

/* Units */
void trn_fe_arm(trn_ctx *ctx);
void trn_fe_cycle(trn_ctx *ctx, int64_t cycle);
void trn_fe_sample(trn_ctx *ctx, int64_t n, int raw_i, int raw_q, int *out_i,
                   int *out_q);
void trn_fe_nco_load(trn_ctx *ctx, int64_t index, int32_t freq);
void trn_fe_track(trn_ctx *ctx, int64_t index, int32_t re, int32_t im);
void trn_fe_freeze(trn_ctx *ctx, int64_t index);
void trn_fe_coh_start(trn_ctx *ctx, int64_t origin);
void trn_fe_mid_request(trn_ctx *ctx, int64_t index);
int32_t trn_fe_final_freq(trn_ctx *ctx);


void trn_acq_arm(trn_ctx *ctx);
void trn_acq_sample(trn_ctx *ctx, int64_t n, int x_i, int x_q);
void trn_acq_tag(trn_ctx *ctx, int64_t index, int ratio);
void trn_acq_search_result(trn_ctx *ctx, int64_t n, int position,
                           uint32_t sum);
void trn_acq_cycle(trn_ctx *ctx, int64_t cycle);
int64_t trn_acq_detect_cycle(int64_t target, int symbols);
int trn_acq_testing(trn_ctx *ctx, int64_t cycle, int *restart);
void trn_acq_detect_event(trn_ctx *ctx);
void trn_acq_cfo_event(trn_ctx *ctx);


void trn_pac_arm(trn_ctx *ctx);
void trn_pac_mf(trn_ctx *ctx, int64_t n, int32_t y_i, int32_t y_q,
                uint32_t mag);
void trn_pac_coh_start(trn_ctx *ctx, int64_t origin, int strong);
void trn_pac_srch_restart(trn_ctx *ctx, int64_t origin);
int trn_pac_wants(trn_ctx *ctx, int64_t n);
void trn_pac_tag(trn_ctx *ctx, int64_t index, int ratio);
void trn_pac_slip(trn_ctx *ctx, int64_t index, int late);
void trn_pac_drift(trn_ctx *ctx, int64_t index, int frac);
int trn_fpt_drift(int ref, uint32_t sum, int count);

void trn_fpt_run(trn_ctx *ctx);
void trn_model_first_path(const int32_t *cir_i, const int32_t *cir_q,
                          int period, int s16, int noise_mult, int peak_frac,
                          int back, int noise_offset, int noise_log2,
                          int32_t ant_delay, uint64_t sfd_time, int symbols,
                          int slip_pending, trn_fpt_state *out);

void trn_sts_bytes(const uint32_t *words, uint8_t bytes[16]);
void trn_sts_drift(trn_ctx *ctx, int64_t index, int frac);
void trn_sts_arm(trn_ctx *ctx);
void trn_sts_sample(trn_ctx *ctx, int64_t n, int y_i, int y_q);
void trn_sts_slip(trn_ctx *ctx, int64_t index, int late);
void trn_sts_sfd(trn_ctx *ctx, int64_t sfd_index, int peak_tap,
                 int slip_pending);
void trn_sts_commit(trn_ctx *ctx);
void trn_sts_stop(trn_ctx *ctx);
void trn_seq_sts_done(trn_ctx *ctx);
int trn_sts_check(trn_ctx *ctx);

void trn_pld_arm(trn_ctx *ctx);
void trn_pld_fingers(trn_ctx *ctx);
void trn_pld_sfd(trn_ctx *ctx, int64_t sfd_index);
void trn_pld_slip(trn_ctx *ctx, int64_t index, int late);
void trn_pld_sample(trn_ctx *ctx, int64_t n, int y_i, int y_q);
void trn_pld_stop(trn_ctx *ctx);
void trn_pld_report(trn_ctx *ctx, uint32_t *words);
void trn_seq_pld_done(trn_ctx *ctx);
void trn_seq_pld_error(trn_ctx *ctx, int code);

void trn_seq_finish(trn_ctx *ctx, int outcome);
void trn_seq_build_report(trn_ctx *ctx);
void trn_seq_detect(trn_ctx *ctx);
void trn_seq_cfo_done(trn_ctx *ctx);
void trn_seq_sfd(trn_ctx *ctx);
void trn_seq_pac_done(trn_ctx *ctx);
uint64_t trn_time_of(trn_ctx *ctx, int64_t n);

#endif
