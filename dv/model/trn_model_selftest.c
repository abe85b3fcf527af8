/* Trnava-UWB model self-test */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "trn_model.h"

#define PI 3.14159265358979323846
#define PULSE_HALF 10
#define MAX_SAMPLES 400000
#define TAIL_CYCLES 30000

typedef struct {
  int length;
  int s16;
  int code[127];
  int sfd16;
  int sfd[16];
  int symbols;
  double delay;
  double amplitude;
  double noise;
  double cfo;
  double ppm;
  int tail_symbols;
  int paths;
  double path_delay[4];
  double path_gain[4];
  double path_phase[4];
  int agc;
  int dc;
  double dc_i;
  double dc_q;
  unsigned seed;
} frame_cfg;

typedef struct {
  int count;
  double *x_i;
  double *x_q;
  double marker;
} frame;

static unsigned rng_state;

/* Draw uniform and normal numbers */
static double uniform(void) {
  rng_state = rng_state * 1664525u + 1013904223u;
  return ((rng_state >> 8) + 0.5) / 16777216.0;
}

static double normal(void) {
  double u = uniform();
  double v = uniform();
  return sqrt(-2.0 * log(u)) * cos(2.0 * PI * v);
}

/* Sample the raised-cosine pulse, time in samples */
static double pulse(double t) {
  double x = t / 2.0;
  double beta = 0.5;
  double s = fabs(x) < 1e-9 ? 1.0 : sin(PI * x) / (PI * x);
  double den = 1.0 - 4.0 * beta * beta * x * x;
  if (fabs(den) < 1e-9) return s * PI / 4.0;
  return s * cos(PI * beta * x) / den;
}

static double drift_scale = 1.0;

static void add_pulse(frame *f, double centre, double gain, double phase) {
  int n;
  centre *= drift_scale;
  int low = (int)floor(centre) - PULSE_HALF;
  for (n = low; n <= low + 2 * PULSE_HALF + 1; n++) {
    double v;
    if (n < 0 || n >= f->count) continue;
    v = gain * pulse(n - centre);
    f->x_i[n] += v * cos(phase);
    f->x_q[n] += v * sin(phase);
  }
}

/* Build a frame at the ADC input */
static void make_frame(const frame_cfg *c, frame *f, int total) {
  int spread = c->s16 ? 16 : 4;
  int symbol_chips = c->length * spread;
  int sfd_count = c->sfd16 ? 16 : 8;
  int s;
  int j;
  int p;
  int n;

  drift_scale = 1.0 - c->ppm * 1e-6;
  f->count = total;
  f->x_i = (double *)calloc((size_t)total, sizeof(double));
  f->x_q = (double *)calloc((size_t)total, sizeof(double));

  /* Place the preamble and SFD pulses */
  for (s = 0; s < c->symbols + sfd_count + c->tail_symbols; s++) {
    int value = s < c->symbols ? 1
                : (s < c->symbols + sfd_count ? c->sfd[s - c->symbols] : 1);
    if (!value) continue;
    for (j = 0; j < c->length; j++) {
      double chip;
      if (!c->code[j]) continue;
      chip = (double)s * symbol_chips + (double)j * spread;
      for (p = 0; p < c->paths; p++)
        add_pulse(f, c->delay + c->path_delay[p] + 2.0 * chip,
                  c->amplitude * c->path_gain[p] * value * c->code[j],
                  c->path_phase[p]);
    }
  }
  f->marker = c->delay + c->path_delay[0] +
              2.0 * ((double)(c->symbols + sfd_count) * symbol_chips + 512.0);
  f->marker *= drift_scale;

  /* Place STS-like pulses after the marker */
  for (j = 0; j < 1024 && !c->tail_symbols; j++) {
    double centre = f->marker / drift_scale + 16.0 * j;
    int sign = (uniform() < 0.5) ? -1 : 1;
    for (p = 0; p < c->paths; p++)
      add_pulse(f, centre + c->path_delay[p] - c->path_delay[0],
                c->amplitude * c->path_gain[p] * sign, c->path_phase[p]);
  }

  /* Apply carrier offset, DC and noise */
  for (n = 0; n < total; n++) {
    double ph = 2.0 * PI * (c->cfo + c->ppm * 8e-6) * n;
    double re = f->x_i[n] * cos(ph) - f->x_q[n] * sin(ph);
    double im = f->x_i[n] * sin(ph) + f->x_q[n] * cos(ph);
    f->x_i[n] = re + c->dc_i + c->noise * normal();
    f->x_q[n] = im + c->dc_q + c->noise * normal();
  }
}

static int quantize(double v) {
  long r = lround(v);
  if (r > 31) r = 31;
  if (r < -32) r = -32;
  return (int)r;
}

/* Program the model registers of a frame */
static void program(trn_ctx *ctx, const frame_cfg *c) {
  unsigned code_regs[8];
  unsigned pattern = 0;
  int spread = c->s16 ? 16 : 4;
  int period = 2 * c->length * spread;
  int j;

  memset(code_regs, 0, sizeof(code_regs));
  for (j = 0; j < c->length; j++) {
    unsigned bits = c->code[j] > 0 ? 1u : (c->code[j] < 0 ? 3u : 0u);
    code_regs[j / 16] |= bits << (2 * (j % 16));
  }
  for (j = 0; j < (c->sfd16 ? 16 : 8); j++) {
    unsigned bits = c->sfd[j] > 0 ? 1u : (c->sfd[j] < 0 ? 3u : 0u);
    pattern |= bits << (2 * j);
  }
  for (j = 0; j < 8; j++) trn_set_reg(ctx, 0x020 + 4u * j, code_regs[j]);
  trn_set_reg(ctx, 0x014,
              (unsigned)c->length | (c->s16 ? 0x100u : 0u) |
                  (c->sfd16 ? 0x200u : 0u) | (8u << 16));
  trn_set_reg(ctx, 0x018, pattern);
  trn_set_reg(ctx, 0x06C, (unsigned)lround(16777216.0 / period));
  trn_set_reg(ctx, 0x040, c->dc ? 0xA1u : 0xA0u);
  trn_set_reg(ctx, 0x048, c->agc ? 0x001001A1u : 0x001001A0u);

  /* Size the SFD timeout to the preamble, keep the other reset values */
  trn_set_reg(ctx, 0x070,
              0x2000u | (unsigned)(c->symbols + (c->sfd16 ? 16 : 8)));

  /* The frames carry no STS, so turn off the STS quality and path tests */
  trn_set_reg(ctx, 0x084, 0u);
  trn_set_reg(ctx, 0x088, 0xFFFFu);
}

typedef struct {
  int done;
  unsigned words[16];
  double gain_code;
  int64_t freq;
} run_result;

/* Push a frame through the model with an RF gain stage */
static void run_frame(trn_ctx *ctx, const frame_cfg *c, const frame *f,
                      uint64_t time0, run_result *result, int settle) {
  int cycle;
  int k;
  int gain_history[64];
  uint64_t time = time0;

  for (k = 0; k < 64; k++) gain_history[k] = 16;
  memset(result, 0, sizeof(*result));
  trn_set_reg(ctx, 0x0B0, 1u);
  trn_arm(ctx, time0);
  /* Zero samples follow the frame until the STS window has ended */
  for (cycle = 0; 3 * cycle + 2 < f->count + 3 * TAIL_CYCLES; cycle++) {
    int code = gain_history[(cycle + 64 - settle) % 64];
    double g = pow(10.0, (code - 16) / 10.0);
    int s[6];
    for (k = 0; k < 3; k++) {
      int n = 3 * cycle + k;
      s[2 * k] = n < f->count ? quantize(g * f->x_i[n]) : 0;
      s[2 * k + 1] = n < f->count ? quantize(g * f->x_q[n]) : 0;
    }
    if (trn_push(ctx, s[0], s[1], s[2], s[3], s[4], s[5], 0, time)) {
      result->done = 1;
      break;
    }
    gain_history[cycle % 64] = trn_rf_gain(ctx);
    (void)c;
    time += 192;
  }
  for (k = 0; k < 16; k++) result->words[k] = trn_report_word(ctx, k);
  result->freq = trn_trace(ctx, TRN_TRACE_FREQ);
  if (getenv("TRN_MODEL_TRACE")) {
    for (k = 0; k < TRN_TRACE_ITEMS; k++)
      printf("  trace %d = %lld\n", k, (long long)trn_trace(ctx, k));
  }
}

/* Fill an m-sequence code of length 2^m - 1, else a random ternary code */
static void make_code(int *code, int length) {
  int degree = length == 31 ? 5 : (length == 63 ? 6 : (length == 127 ? 7 : 0));
  int bits[127];
  int j;
  for (j = 0; j < length; j++) {
    if (degree) {
      bits[j] = j == 0 ? 1 : (j < degree ? 0 : bits[j - degree] ^ bits[j - degree + 1 + (degree == 5)]);
      code[j] = bits[j] ? 1 : -1;
    } else {
      double u = uniform();
      code[j] = u < 0.15 ? 0 : (u < 0.575 ? 1 : -1);
    }
  }
}

static void default_frame(frame_cfg *c, int length, int s16, unsigned seed) {
  int j;
  static const int sfd8[8] = {0, 1, 0, -1, 1, 0, 0, -1};
  memset(c, 0, sizeof(*c));
  c->length = length;
  c->s16 = s16;
  c->seed = seed;
  rng_state = seed * 2654435761u + 12345u;
  make_code(c->code, length);
  for (j = 0; j < 8; j++) c->sfd[j] = sfd8[j];
  c->symbols = 40;
  c->delay = 3000.0;
  c->amplitude = 12.0;
  c->paths = 1;
  c->path_gain[0] = 1.0;
}

static int passed;
static int failed;

static void check(int ok, const char *name, const char *detail) {
  if (ok) {
    passed++;
    printf("PASS model_%s %s\n", name, detail);
  } else {
    failed++;
    printf("FAIL model_%s %s\n", name, detail);
  }
  fflush(stdout);
}

static uint64_t report_ts(const run_result *r) {
  return (uint64_t)r->words[4] | ((uint64_t)(r->words[5] & 0xFF) << 32);
}

/* Clean frame detects, accumulates and times */
static void test_clean(int length, int s16, double delay, double cfo) {
  frame_cfg c;
  frame f;
  run_result r;
  trn_ctx *ctx = trn_new();
  char name[64];
  char detail[256];
  int64_t expect;
  int64_t got;
  int spread = s16 ? 16 : 4;
  int total;

  default_frame(&c, length, s16, 1u + (unsigned)length);
  c.delay = delay;
  c.cfo = cfo;
  total = (int)delay + (c.symbols + 8) * 2 * length * spread + 40000;
  make_frame(&c, &f, total);
  program(ctx, &c);
  run_frame(ctx, &c, &f, 1000000, &r, 16);

  expect = 1000000 + (int64_t)llround(f.marker * 64.0);
  got = (int64_t)report_ts(&r);
  snprintf(name, sizeof(name), "clean_L%d_S%d_cfo%g", length, spread, cfo);
  snprintf(detail, sizeof(detail),
           "done=%d code=%u symbols=%u ts=%lld expect=%lld error=%lld",
           r.done, r.words[0] & 0xF, r.words[9] >> 16, (long long)got,
           (long long)expect, (long long)(got - expect));
  check(r.done && (r.words[0] & 0xF) == 0 && (r.words[1] & 1) &&
            llabs((long long)(got - expect)) <= 16,
        name, detail);
  free(f.x_i);
  free(f.x_q);
  trn_free(ctx);
}

/* One-sample delay moves the timestamp by 64 */
static void test_delay_step(int length, int s16, double cfo, int agc) {
  frame_cfg c;
  frame f;
  run_result r;
  uint64_t ts[4];
  int ok = 1;
  int k;
  char name[64];
  char detail[256];
  int spread = s16 ? 16 : 4;

  for (k = 0; k < 4; k++) {
    trn_ctx *ctx = trn_new();
    int total;
    default_frame(&c, length, s16, 77u);
    c.delay = 2000.3 + k;
    c.cfo = cfo;
    c.agc = agc;
    c.amplitude = agc ? 5.0 : 12.0;
    total = (int)c.delay + (c.symbols + 8) * 2 * length * spread + 40000;
    make_frame(&c, &f, total);
    program(ctx, &c);
    run_frame(ctx, &c, &f, 5000, &r, 16);
    ts[k] = report_ts(&r);
    if (!r.done || (r.words[0] & 0xF) != 0) ok = 0;
    free(f.x_i);
    free(f.x_q);
    trn_free(ctx);
  }
  for (k = 1; k < 4; k++)
    if (ts[k] - ts[k - 1] != 64) ok = 0;
  snprintf(name, sizeof(name), "delay_step_L%d_S%d_agc%d", length, spread, agc);
  snprintf(detail, sizeof(detail), "steps=%u ts=%llu %llu %llu %llu",
           (r.words[1] >> 8) & 0xFF,
           (unsigned long long)ts[0], (unsigned long long)ts[1],
           (unsigned long long)ts[2], (unsigned long long)ts[3]);
  check(ok, name, detail);
}

/* Noise alone never detects within the timeout */
static void test_noise_only(void) {
  frame_cfg c;
  frame f;
  run_result r;
  trn_ctx *ctx = trn_new();
  char detail[128];
  default_frame(&c, 63, 0, 5u);
  c.symbols = 0;
  c.amplitude = 0.0;
  c.noise = 3.0;
  make_frame(&c, &f, 120000);
  program(ctx, &c);
  trn_set_reg(ctx, 0x068, 100);
  run_frame(ctx, &c, &f, 0, &r, 16);
  snprintf(detail, sizeof(detail), "done=%d code=%u", r.done, r.words[0] & 0xF);
  check(r.done && (r.words[0] & 0xF) == 1, "noise_only_timeout", detail);
  free(f.x_i);
  free(f.x_q);
  trn_free(ctx);
}

/* Faint noise whose magnitudes are mostly zero never detects */
static void test_noise_floor(void) {
  frame_cfg c;
  frame f;
  run_result r;
  trn_ctx *ctx = trn_new();
  char detail[128];
  default_frame(&c, 31, 0, 6u);
  c.symbols = 0;
  c.amplitude = 0.0;
  c.noise = 0.5;
  make_frame(&c, &f, 20000);
  program(ctx, &c);
  trn_set_reg(ctx, 0x068, 16);
  run_frame(ctx, &c, &f, 0, &r, 16);
  snprintf(detail, sizeof(detail), "done=%d code=%u", r.done,
           r.words[0] & 0xF);
  check(r.done && (r.words[0] & 0xF) == 1, "noise_floor_timeout", detail);
  free(f.x_i);
  free(f.x_q);
  trn_free(ctx);
}

/* The peak index is the output of the largest single sum */
static void test_acq_peak(int length, int s16, double delay) {
  frame_cfg c;
  frame f;
  run_result r;
  trn_ctx *ctx = trn_new();
  char name[64];
  char detail[256];
  int spread = s16 ? 16 : 4;
  int64_t period = 2 * length * spread;
  int64_t expect = ((int64_t)delay + 2 * (length - 1) * spread) % period;
  int64_t got;
  int total;

  default_frame(&c, length, s16, 3u + (unsigned)length);
  c.delay = delay;
  total = (int)delay + (c.symbols + 8) * 2 * length * spread + 20000;
  make_frame(&c, &f, total);
  program(ctx, &c);
  run_frame(ctx, &c, &f, 0, &r, 16);
  got = trn_trace(ctx, TRN_TRACE_PEAK_INDEX) % period;
  snprintf(name, sizeof(name), "acq_peak_L%d_S%d", length, spread);
  snprintf(detail, sizeof(detail), "code=%u peak=%lld position=%lld expect=%lld",
           r.words[0] & 0xF, (long long)trn_trace(ctx, TRN_TRACE_PEAK_INDEX),
           (long long)got, (long long)expect);
  check(r.done && (r.words[0] & 0xF) == 0 && got == expect, name, detail);
  free(f.x_i);
  free(f.x_q);
  trn_free(ctx);
}

/* Run one frame in a fresh context and return the report */
static void run_case(frame_cfg *c, int extra_cycles, uint32_t reg_addr,
                     uint32_t reg_value, run_result *r, double *marker) {
  frame f;
  trn_ctx *ctx = trn_new();
  int spread = c->s16 ? 16 : 4;
  int total = (int)c->delay +
              (c->symbols + 16 + c->tail_symbols) * 2 * c->length * spread +
              3 * extra_cycles;
  make_frame(c, &f, total);
  program(ctx, c);
  if (reg_addr) trn_set_reg(ctx, reg_addr, reg_value);
  run_frame(ctx, c, &f, 7777, r, 16);
  if (marker) *marker = f.marker;
  free(f.x_i);
  free(f.x_q);
  trn_free(ctx);
}

/* Missing SFD ends in the SFD timeout */
static void test_sfd_timeout(void) {
  frame_cfg c;
  run_result r;
  char detail[128];
  default_frame(&c, 63, 0, 11u);
  c.symbols = 60;
  memset(c.sfd, 0, sizeof(c.sfd));
  c.sfd[0] = 1;
  c.sfd[1] = 1;
  run_case(&c, 20000, 0x070, 0x1000u | 30u, &r, NULL);
  snprintf(detail, sizeof(detail), "done=%d code=%u state=%u", r.done,
           r.words[0] & 0xF, (r.words[0] >> 4) & 0xF);
  check(r.done && (r.words[0] & 0xF) == 2 && ((r.words[0] >> 4) & 0xF) == 3,
        "sfd_timeout", detail);
}

/* Preamble after the SFD ends in the false SFD error */
static void test_false_sfd(void) {
  frame_cfg c;
  run_result r;
  char detail[128];
  default_frame(&c, 63, 0, 12u);
  c.tail_symbols = 4;
  run_case(&c, 20000, 0, 0, &r, NULL);
  snprintf(detail, sizeof(detail), "done=%d code=%u state=%u", r.done,
           r.words[0] & 0xF, (r.words[0] >> 4) & 0xF);
  check(r.done && (r.words[0] & 0xF) == 3 && ((r.words[0] >> 4) & 0xF) == 4,
        "false_sfd", detail);
}

/* The key and counter are spent at the SFD. An attempt that reaches
   coherent start and ends in the SFD timeout leaves the set fresh for the
   next arm, while one that declares a false SFD spends it. */
static void test_key_at_sfd(void) {
  frame_cfg c;
  frame f;
  run_result r;
  trn_ctx *timeout_ctx = trn_new();
  trn_ctx *false_ctx = trn_new();
  char detail[300];
  int64_t fresh[2];
  int64_t stale[2];
  unsigned words[2];

  default_frame(&c, 63, 0, 11u);
  c.symbols = 60;
  memset(c.sfd, 0, sizeof(c.sfd));
  c.sfd[0] = 1;
  c.sfd[1] = 1;
  make_frame(&c, &f, (int)c.delay + (c.symbols + 16) * 504 + 60000);
  program(timeout_ctx, &c);
  trn_set_reg(timeout_ctx, 0x070, 0x1000u | 30u);
  run_frame(timeout_ctx, &c, &f, 7777, &r, 16);
  words[0] = r.words[0] & 0xFF;
  fresh[0] = trn_sts_query(timeout_ctx, TRN_STS_FRESH);
  trn_arm(timeout_ctx, 0);
  stale[0] = trn_sts_query(timeout_ctx, TRN_STS_STALE);
  free(f.x_i);
  free(f.x_q);

  default_frame(&c, 63, 0, 12u);
  c.tail_symbols = 4;
  make_frame(&c, &f, (int)c.delay + (c.symbols + 20) * 504 + 60000);
  program(false_ctx, &c);
  run_frame(false_ctx, &c, &f, 7777, &r, 16);
  words[1] = r.words[0] & 0xFF;
  fresh[1] = trn_sts_query(false_ctx, TRN_STS_FRESH);
  trn_arm(false_ctx, 0);
  stale[1] = trn_sts_query(false_ctx, TRN_STS_STALE);
  free(f.x_i);
  free(f.x_q);

  snprintf(detail, sizeof(detail),
           "SFD timeout: outcome %02x fresh %lld next stale %lld; false SFD: "
           "outcome %02x fresh %lld next stale %lld",
           words[0], (long long)fresh[0], (long long)stale[0], words[1],
           (long long)fresh[1], (long long)stale[1]);
  check(words[0] == 0x32 && fresh[0] == 1 && stale[0] == 0 &&
            words[1] == 0x43 && fresh[1] == 0 && stale[1] == 1,
        "sts_key_spent_at_sfd", detail);
  trn_free(timeout_ctx);
  trn_free(false_ctx);
}

/* Abort during search reports the search state */
static void test_abort(void) {
  frame_cfg c;
  frame f;
  trn_ctx *ctx = trn_new();
  char detail[128];
  int cycle;
  int done = 0;
  uint32_t w0;
  default_frame(&c, 63, 0, 13u);
  make_frame(&c, &f, 60000);
  program(ctx, &c);
  trn_arm(ctx, 100);
  for (cycle = 0; cycle < 400 && !done; cycle++) {
    int k = 3 * cycle;
    if (cycle == 300) trn_set_reg(ctx, 0x004, 2u);
    done = trn_push(ctx, quantize(f.x_i[k]), quantize(f.x_q[k]),
                    quantize(f.x_i[k + 1]), quantize(f.x_q[k + 1]),
                    quantize(f.x_i[k + 2]), quantize(f.x_q[k + 2]), 0,
                    100 + 192u * (unsigned)cycle);
  }
  w0 = trn_report_word(ctx, 0);
  snprintf(detail, sizeof(detail), "done=%d word0=%08x arm=%u", done, w0,
           trn_report_word(ctx, 2));
  check(done && (w0 & 0xFF) == 0x1A && trn_report_word(ctx, 2) == 100,
        "abort_in_search", detail);
  free(f.x_i);
  free(f.x_q);
  trn_free(ctx);
}

/* Carrier offset with matching sample drift gives slips */
static void test_drift_noise(double ppm, double noise, int symbols) {
  frame_cfg c;
  run_result r;
  double marker;
  char name[64];
  char detail[256];
  int64_t expect;
  int64_t got;
  default_frame(&c, 127, 0, 31u);
  c.symbols = symbols;
  c.ppm = ppm;
  c.noise = noise;
  run_case(&c, 20000, 0, 0, &r, &marker);
  expect = 7777 + (int64_t)llround(marker * 64.0);
  got = (int64_t)report_ts(&r);
  snprintf(name, sizeof(name), "drift_noise_%+gppm", ppm);
  snprintf(detail, sizeof(detail), "code=%u pnr=%u error=%lld", r.words[0] & 0xF,
           r.words[6] >> 16, (long long)(got - expect));
  check(r.done && (r.words[0] & 0xF) == 0 && llabs((long long)(got - expect)) <= 64,
        name, detail);
}

static void test_drift(double ppm) {
  frame_cfg c;
  run_result r;
  double marker;
  char name[64];
  char detail[256];
  int64_t expect;
  int64_t got;
  int slips;
  default_frame(&c, 127, 0, 14u);
  c.symbols = 64;
  c.ppm = ppm;
  run_case(&c, 20000, 0, 0, &r, &marker);
  expect = 7777 + (int64_t)llround(marker * 64.0);
  got = (int64_t)report_ts(&r);
  slips = (int8_t)(r.words[1] >> 24);
  snprintf(name, sizeof(name), "drift_%+gppm", ppm);
  snprintf(detail, sizeof(detail),
           "code=%u slips=%d freq=%d ts=%lld expect=%lld error=%lld",
           r.words[0] & 0xF, slips, (int)((int32_t)r.words[3] >> 8),
           (long long)got, (long long)expect, (long long)(got - expect));
  check(r.done && (r.words[0] & 0xF) == 0 && slips != 0 &&
            (ppm > 0 ? slips < 0 : slips > 0) &&
            llabs((long long)(got - expect)) <= 64,
        name, detail);
}

/* Noisy multipath frames detect and time within a sample */
static void test_multipath(unsigned seed) {
  frame_cfg c;
  run_result r;
  double marker;
  char name[64];
  char detail[256];
  int64_t expect;
  int64_t got;
  default_frame(&c, 127, 0, seed);
  c.noise = 2.0;
  c.amplitude = 10.0;
  c.paths = 3;
  c.path_delay[0] = 0.0;
  c.path_delay[1] = 2.7;
  c.path_delay[2] = 6.1;
  c.path_gain[0] = 1.0;
  c.path_gain[1] = 0.6;
  c.path_gain[2] = 0.35;
  c.path_phase[1] = 1.1;
  c.path_phase[2] = -2.0;
  c.cfo = 1e-5;
  run_case(&c, 20000, 0, 0, &r, &marker);
  expect = 7777 + (int64_t)llround(marker * 64.0);
  got = (int64_t)report_ts(&r);
  snprintf(name, sizeof(name), "multipath_seed%u", seed);
  snprintf(detail, sizeof(detail), "code=%u pnr=%u ts=%lld error=%lld",
           r.words[0] & 0xF, r.words[6] >> 16, (long long)got,
           (long long)(got - expect));
  check(r.done && (r.words[0] & 0xF) == 0 &&
            llabs((long long)(got - expect)) <= 64,
        name, detail);
}

/* AGC steps a weak frame up and the attempt still succeeds */
static void test_agc(const char *name, double amplitude, double noise) {
  frame_cfg c;
  run_result r;
  double marker;
  char detail[256];
  int64_t expect;
  int64_t got;
  default_frame(&c, 127, 0, 15u);
  c.agc = 1;
  c.amplitude = amplitude;
  c.noise = noise;
  c.symbols = 64;
  c.delay = 200.0;
  run_case(&c, 20000, 0, 0, &r, &marker);
  expect = 7777 + (int64_t)llround(marker * 64.0);
  got = (int64_t)report_ts(&r);
  snprintf(detail, sizeof(detail), "code=%u steps=%u symbols=%u error=%lld",
           r.words[0] & 0xF, (r.words[1] >> 8) & 0xFF, r.words[9] >> 16,
           (long long)(got - expect));
  check(r.done && (r.words[0] & 0xF) == 0 && ((r.words[1] >> 8) & 0xFF) > 0 &&
            llabs((long long)(got - expect)) <= 64,
        name, detail);
}

/* Two contexts give identical reports and keep their own counts */
static void test_contexts(void) {
  frame_cfg c;
  frame f;
  run_result r1;
  run_result r2;
  run_result r3;
  trn_ctx *a = trn_new();
  trn_ctx *b = trn_new();
  char detail[128];
  int same;
  default_frame(&c, 63, 0, 16u);
  c.noise = 1.0;
  make_frame(&c, &f, 60000);
  program(a, &c);
  program(b, &c);
  run_frame(a, &c, &f, 500, &r1, 16);
  run_frame(b, &c, &f, 500, &r2, 16);
  run_frame(a, &c, &f, 500, &r3, 16);
  same = memcmp(r1.words, r2.words, sizeof(r1.words)) == 0 &&
         memcmp(r1.words + 1, r3.words + 1, sizeof(r1.words) - 4) == 0;
  snprintf(detail, sizeof(detail), "same=%d attempt=%u,%u,%u", same,
           (r1.words[0] >> 8) & 0xFF, (r2.words[0] >> 8) & 0xFF,
           (r3.words[0] >> 8) & 0xFF);
  check(r1.done && same && ((r3.words[0] >> 8) & 0xFF) == 1 &&
            ((r2.words[0] >> 8) & 0xFF) == 0,
        "two_contexts", detail);
  free(f.x_i);
  free(f.x_q);
  trn_free(a);
  trn_free(b);
}

/* Check the threshold table against entries of the specification */
static void test_thr_table(void) {
  static const int k_values[4] = {1, 3, 5, 7};
  static const int n_values[6] = {2, 3, 11, 12, 32, 63};
  static const int expect[4][6] = {{14882, 10118, 7729, 7726, 7722, 7722},
                                   {16171, 9384, 3817, 3697, 3099, 3065},
                                   {16839, 9655, 3505, 3347, 2253, 1939},
                                   {17033, 9760, 3514, 3351, 2191, 1792}};
  int ok = 1;
  int i;
  int j;
  for (i = 0; i < 4; i++)
    for (j = 0; j < 6; j++)
      if (trn_model_thr_factor(k_values[i], n_values[j]) != expect[i][j])
        ok = 0;
  if (trn_model_thr_factor(5, 64) != 1939 ||
      trn_model_thr_factor(5, 2000) != 1939 ||
      trn_model_thr_factor(0, 2) != 14882)
    ok = 0;
  check(ok, "thr_table", "");
}

/* Feed one search pass of P = 128 with every sum equal to base, apart from
   up to two given positions */
static int feed_pass(trn_ctx *ctx, int pass, uint32_t base, int pos_a,
                     uint32_t sum_a, int pos_b, uint32_t sum_b) {
  int position;
  int detected = 0;
  for (position = 0; position < 128; position++) {
    uint32_t sum = base;
    if (position == pos_a) sum = sum_a;
    if (position == pos_b) sum = sum_b;
    detected = trn_unit_acq_sum(ctx, 128 + 128 * (int64_t)(pass - 1) + position,
                                position, sum);
  }
  return detected;
}

static trn_ctx *detector_context(uint32_t acq_cfg, uint32_t thr) {
  trn_ctx *ctx = trn_new();
  trn_set_reg(ctx, 0x014, 16);
  trn_set_reg(ctx, 0x06C, 131072);
  trn_set_reg(ctx, 0x060, acq_cfg);
  trn_set_reg(ctx, 0x064, thr);
  trn_arm(ctx, 0);
  return ctx;
}

/* Thresholds, clip, floor and confirmation worked by hand from the rules */
static void test_detector_rules(void) {
  char detail[256];
  trn_ctx *ctx;
  int64_t t2;
  int64_t t3;
  int64_t floor3;
  int64_t peak;
  int d2;
  int d3;
  int d4;

  /* M[1] = 100 gives T[2] = 100 * 256 * 16839 >> 18 = 1644, not crossed by
     1644. M[2] = 14344 * 2^17 >> 24 = 112 gives T[3] = 1056, crossed by 1057
     at position 90, so n_pk = 128 + 2 * 128 + 90 - 4 */
  ctx = detector_context(0x0008005A, 256);
  feed_pass(ctx, 1, 100, -1, 0, -1, 0);
  d2 = feed_pass(ctx, 2, 100, 37, 1644, -1, 0);
  t2 = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD);
  d3 = feed_pass(ctx, 3, 100, 90, 1057, -1, 0);
  t3 = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD);
  peak = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_PEAK_INDEX);
  snprintf(detail, sizeof(detail), "T2=%lld d2=%d T3=%lld d3=%d peak=%lld",
           (long long)t2, d2, (long long)t3, d3, (long long)peak);
  check(t2 == 1644 && !d2 && t3 == 1056 && d3 && peak == 470 &&
            trn_unit_acq_query(ctx, TRN_UNIT_ACQ_PASSES) == 3,
        "acq_threshold_passes", detail);
  trn_free(ctx);

  /* THR = 4095: pass 3 clips 10000 to 16 * M[1] = 1600, so
     M[3] = 14300 * 2^17 >> 24 = 111, and 10000 stays below T[3] = 15082 */
  ctx = detector_context(0x0008005A, 4095);
  feed_pass(ctx, 1, 100, -1, 0, -1, 0);
  d2 = feed_pass(ctx, 2, 100, -1, 0, -1, 0);
  t2 = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD);
  d3 = feed_pass(ctx, 3, 100, 10, 10000, -1, 0);
  t3 = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD);
  floor3 = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_FLOOR);
  snprintf(detail, sizeof(detail), "T2=%lld T3=%lld M3=%lld d=%d%d",
           (long long)t2, (long long)t3, (long long)floor3, d2, d3);
  check(t2 == 26304 && t3 == 15082 && floor3 == 111 && !d2 && !d3,
        "acq_floor_clip", detail);
  trn_free(ctx);

  /* CONFIRM = 1: crossings at positions 127 and then 0 are near across the
     pass boundary. M[2] = 15700 * 2^17 >> 24 = 122 gives T[3] = 1150 */
  ctx = detector_context(0x0008105A, 256);
  feed_pass(ctx, 1, 100, -1, 0, -1, 0);
  d2 = feed_pass(ctx, 2, 100, 127, 3000, -1, 0);
  d3 = feed_pass(ctx, 3, 100, 0, 3000, -1, 0);
  t3 = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD);
  peak = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_PEAK_INDEX);
  snprintf(detail, sizeof(detail), "d2=%d d3=%d T3=%lld peak=%lld", d2, d3,
           (long long)t3, (long long)peak);
  check(!d2 && d3 && t3 == 1150 && peak == 380, "acq_confirm_wrap", detail);
  trn_free(ctx);

  /* CONFIRM = 1: crossings at positions 20 and 60 are not near, the count
     restarts and the third crossing at 61 detects against T[4] = 779 */
  ctx = detector_context(0x0008105A, 256);
  feed_pass(ctx, 1, 100, -1, 0, -1, 0);
  d2 = feed_pass(ctx, 2, 100, 20, 3000, -1, 0);
  d3 = feed_pass(ctx, 3, 100, 60, 3000, -1, 0);
  d4 = feed_pass(ctx, 4, 100, 61, 3000, -1, 0);
  snprintf(detail, sizeof(detail), "d=%d%d%d T4=%lld", d2, d3, d4,
           (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD));
  check(!d2 && !d3 && d4 &&
            trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD) == 779,
        "acq_confirm_restart", detail);
  trn_free(ctx);

  /* Leak shift 0 reads k = 1, and an all-zero pass floors M at 64:
     T[2] = 64 * 256 * 14882 >> 18 = 930, crossed by 931 */
  ctx = detector_context(0x0008000A, 256);
  feed_pass(ctx, 1, 0, -1, 0, -1, 0);
  d2 = feed_pass(ctx, 2, 0, 5, 931, 6, 930);
  t2 = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD);
  peak = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_PEAK_INDEX);
  snprintf(detail, sizeof(detail), "T2=%lld d2=%d peak=%lld", (long long)t2,
           d2, (long long)peak);
  check(t2 == 930 && d2 && peak == 128 + 128 + 5 - 4, "acq_floor_minimum",
        detail);
  trn_free(ctx);
}

/* Up steps restart the pass statistics, worked by hand for P = 128, where
   an up step at g reaches every magnitude input from R = g + 125 */
static void test_detector_gain(void) {
  char detail[256];
  trn_ctx *ctx;
  int d2;
  int d3;
  int d4;
  int d5;
  int late;
  int64_t number4;
  int64_t number5;

  /* Up step at g = 300: passes 2 and 3 hold indices from 303 and start
     before R = 425, so they take no decision. Pass 4 starts at 512 and is
     pass 1 again, M = 62700 * 2^17 >> 24 = 489, and pass 5 is pass 2 with
     T = 489 * 256 * 16839 >> 18 = 8041, crossed by 8042 at position 7 */
  ctx = detector_context(0x0008005A, 256);
  feed_pass(ctx, 1, 100, -1, 0, -1, 0);
  trn_unit_acq_tag(ctx, 300, 20626);
  d2 = feed_pass(ctx, 2, 100, 100, 50000, -1, 0);
  d3 = feed_pass(ctx, 3, 100, 100, 50000, -1, 0);
  d4 = feed_pass(ctx, 4, 100, 100, 50000, -1, 0);
  number4 = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_NUMBER);
  d5 = feed_pass(ctx, 5, 100, 7, 8042, -1, 0);
  snprintf(detail, sizeof(detail),
           "d=%d%d%d%d number4=%lld T=%lld peak=%lld", d2, d3, d4, d5,
           (long long)number4,
           (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD),
           (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_PEAK_INDEX));
  check(!d2 && !d3 && !d4 && d5 && number4 == 1 &&
            trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD) == 8041 &&
            trn_unit_acq_query(ctx, TRN_UNIT_ACQ_PEAK_INDEX) ==
                128 + 4 * 128 + 7 - 4,
        "acq_gain_restart", detail);
  trn_free(ctx);

  /* A down step, and an up step whose R = 125 is not after O = 128, leave
     the statistics alone, so pass 2 crosses T[2] = 1644 */
  ctx = detector_context(0x0008005A, 256);
  feed_pass(ctx, 1, 100, -1, 0, -1, 0);
  trn_unit_acq_tag(ctx, 300, 13014);
  trn_unit_acq_tag(ctx, 0, 32690);
  d2 = feed_pass(ctx, 2, 100, 40, 1645, -1, 0);
  snprintf(detail, sizeof(detail), "d2=%d number=%lld", d2,
           (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_NUMBER));
  check(d2 && trn_unit_acq_query(ctx, TRN_UNIT_ACQ_NUMBER) == 2,
        "acq_gain_ignored", detail);
  trn_free(ctx);

  /* A second up step at 400 before R = 425 of the first extends the range
     to R = 525: pass 4 (512 to 639) takes no decision, pass 5 is pass 1 */
  ctx = detector_context(0x0008005A, 256);
  feed_pass(ctx, 1, 100, -1, 0, -1, 0);
  trn_unit_acq_tag(ctx, 300, 20626);
  feed_pass(ctx, 2, 100, -1, 0, -1, 0);
  trn_unit_acq_tag(ctx, 400, 20626);
  d3 = feed_pass(ctx, 3, 100, -1, 0, -1, 0);
  d4 = feed_pass(ctx, 4, 100, 100, 50000, -1, 0);
  number4 = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_NUMBER);
  d5 = feed_pass(ctx, 5, 100, 100, 50000, -1, 0);
  snprintf(detail, sizeof(detail), "d=%d%d%d number4=%lld number5=%lld", d3,
           d4, d5, (long long)number4,
           (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_NUMBER));
  check(!d3 && !d4 && !d5 && number4 == 4 &&
            trn_unit_acq_query(ctx, TRN_UNIT_ACQ_NUMBER) == 1,
        "acq_gain_extend", detail);
  trn_free(ctx);

  /* With SETTLE = 16 a further step extends the range of R = 425 up to
     g = 511 + 48 + 81 = 640, even after pass 4 has opened at 512 */
  for (late = 0; late < 2; late++) {
    int position;
    ctx = detector_context(0x0008005A, 256);
    feed_pass(ctx, 1, 100, -1, 0, -1, 0);
    trn_unit_acq_tag(ctx, 300, 20626);
    feed_pass(ctx, 2, 100, -1, 0, -1, 0);
    feed_pass(ctx, 3, 100, -1, 0, -1, 0);
    for (position = 0; position < 128; position++) {
      if (position == 30) trn_unit_acq_tag(ctx, 640 + late, 20626);
      trn_unit_acq_sum(ctx, 512 + position, position, 100);
    }
    number4 = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_NUMBER);
    d5 = feed_pass(ctx, 5, 100, 100, 50000, -1, 0);
    number5 = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_NUMBER);
    feed_pass(ctx, 6, 100, -1, 0, -1, 0);
    snprintf(detail, sizeof(detail), "g=%d d5=%d numbers=%lld,%lld,%lld",
             640 + late, d5, (long long)number4, (long long)number5,
             (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_NUMBER));

    /* At 640 pass 4 keeps its number and the range ends at R = 765. At 641
       the step starts a range of its own from 644, and pass 4 stays pass 1 */
    check(!d5 &&
              number4 == (late ? 1 : 4) && number5 == (late ? 2 : 5) &&
              trn_unit_acq_query(ctx, TRN_UNIT_ACQ_NUMBER) == 1,
          late ? "acq_gain_own_range" : "acq_gain_extend_late", detail);
    trn_free(ctx);
  }
}

/* The first of equal largest sums is the crossing element */
static void test_detector_tie(void) {
  char detail[128];
  trn_ctx *ctx = detector_context(0x0008005A, 256);
  int detected;
  feed_pass(ctx, 1, 100, -1, 0, -1, 0);
  detected = feed_pass(ctx, 2, 100, 50, 5000, 51, 5000);
  snprintf(detail, sizeof(detail), "d=%d peak=%lld", detected,
           (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_PEAK_INDEX));
  check(detected && trn_unit_acq_query(ctx, TRN_UNIT_ACQ_PEAK_INDEX) ==
                        128 + 128 + 50 - 4,
        "acq_first_largest", detail);
  trn_free(ctx);
}

/* Feed the carrier outputs t[i] - 1 .. t[i] + 1 of a candidate for
   i = 2 .. N + 1, with y(t[i] +- 1) = y(t[i]) / 2 so that w[i] = 3 y(t[i]) / 4.
   A preamble turns by turn_per_symbol, an STS symbol takes the sign of
   signs[i - 2]. The exact W sum and the sum of |Z[D]| go to the caller. */
static void feed_symbols(trn_ctx *ctx, int64_t peak, int symbols,
                         double amplitude, double turn_per_symbol,
                         const int *signs, int64_t *w_sum, double *z_sum) {
  int32_t w_i[17] = {0};
  int32_t w_q[17] = {0};
  int i;
  int lag;
  *w_sum = 0;
  *z_sum = 0.0;
  for (i = 2; i <= symbols + 1; i++) {
    double phase = 2.0 * PI * turn_per_symbol * i;
    int sign = signs ? signs[i - 2] : 1;
    int y_i = 4 * (int)lround(sign * amplitude * cos(phase) / 4.0);
    int y_q = 4 * (int)lround(sign * amplitude * sin(phase) / 4.0);
    int64_t t = peak + (int64_t)i * 128;
    trn_unit_acq_output(ctx, t - 1, y_i / 2, y_q / 2, NULL, NULL);
    trn_unit_acq_output(ctx, t, y_i, y_q, NULL, NULL);
    trn_unit_acq_output(ctx, t + 1, y_i / 2, y_q / 2, NULL, NULL);
    w_i[i] = 3 * y_i / 4;
    w_q[i] = 3 * y_q / 4;
  }
  for (lag = 1; lag <= symbols - 1 && lag <= 8; lag *= 2) {
    double re = 0.0;
    double im = 0.0;
    for (i = 2 + lag; i <= symbols + 1; i++) {
      re += (double)w_i[i] * w_i[i - lag] + (double)w_q[i] * w_q[i - lag];
      im += (double)w_q[i] * w_i[i - lag] - (double)w_i[i] * w_q[i - lag];
      *w_sum += (int64_t)w_i[i] * w_i[i] + (int64_t)w_q[i] * w_q[i] +
                (int64_t)w_i[i - lag] * w_i[i - lag] +
                (int64_t)w_q[i - lag] * w_q[i - lag];
    }
    *z_sum += sqrt(re * re + im * im);
  }
}

/* The CORDIC x of every lag is |Z[D]| times the gain 1.64676 within a few
   units */
static int cordic_close(int64_t x_sum, double z_sum, int lags) {
  return fabs((double)x_sum - 1.6467602581 * z_sum) <= 8.0 * lags + 1e-6 * z_sum;
}

/* Lead a detector of P = 128 to a candidate at the end of pass 3 with
   peak index 470, as in acq_threshold_passes */
static trn_ctx *candidate_context(uint32_t acq_cfg) {
  trn_ctx *ctx = detector_context(acq_cfg, 256);
  feed_pass(ctx, 1, 100, -1, 0, -1, 0);
  feed_pass(ctx, 2, 100, -1, 0, -1, 0);
  feed_pass(ctx, 3, 100, 90, 1057, -1, 0);
  return ctx;
}

/* Signs of two sets of eight STS symbols. Their products over the lags 1, 2
   and 4 sum to -1, 0 and 0 in the first set and to -3, 0 and -4 in the
   second. */
static const int sts_signs[16] = {1, 1, -1, 1, -1, -1, -1, 1,
                                  1, -1, 1, 1, -1, 1, -1, -1};

/* A repeating preamble passes the test and is the detection */
static void test_preamble_passes(void) {
  trn_ctx *ctx = candidate_context(0x0008005A);
  char detail[320];
  int64_t w_sum;
  double z_sum;
  int pending = (int)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_CANDIDATE);
  int64_t state = trn_trace(ctx, TRN_TRACE_STATE);

  feed_symbols(ctx, 470, 8, 2000.0, 0.1, NULL, &w_sum, &z_sum);
  snprintf(detail, sizeof(detail),
           "pending=%d state=%lld,%lld candidates=%lld passed=%lld x=%lld "
           "(%.0f) W=%lld (%lld) detected=%lld nco=%lld",
           pending, (long long)state, (long long)trn_trace(ctx, TRN_TRACE_STATE),
           (long long)trn_trace(ctx, TRN_TRACE_CANDIDATES),
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_PASSED),
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_X_SUM),
           1.6467602581 * z_sum,
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_W_SUM),
           (long long)w_sum,
           (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_DETECTED),
           (long long)trn_trace(ctx, TRN_TRACE_NCO_INDEX));

  /* The sequencer stays in SEARCH until the test, then reaches ACCUM */
  check(pending && state == 1 && trn_trace(ctx, TRN_TRACE_STATE) == 3 &&
            trn_trace(ctx, TRN_TRACE_CANDIDATES) == 1 &&
            trn_acq_candidate(ctx, 0, TRN_CAND_PASSED) == 1 &&
            trn_acq_candidate(ctx, 0, TRN_CAND_W_SUM) == w_sum &&
            cordic_close(trn_acq_candidate(ctx, 0, TRN_CAND_X_SUM), z_sum, 3) &&
            trn_unit_acq_query(ctx, TRN_UNIT_ACQ_DETECTED) == 1 &&
            trn_trace(ctx, TRN_TRACE_PEAK_INDEX) == 470 &&
            trn_trace(ctx, TRN_TRACE_SEARCH_PASSES) == 3 &&
            trn_trace(ctx, TRN_TRACE_NCO_INDEX) == 470 + 9 * 128 + 768 &&
            trn_trace(ctx, TRN_TRACE_RESTART_ORIGIN) == 768,
        "acq_preamble_passes", detail);
  trn_free(ctx);
}

/* STS symbols fail the test of a strong candidate. The search restarted at
   the candidate, whose pass ends at element 511 whatever its position, at
   O_r = 511 + 1 + 2 * 128 = 768, and passes 4 and 5 before it take no
   decision however large. The candidate is under test from the cycle after
   it is found until the cycle after its acq_detect cycle. */
static void test_sts_fails(int position) {
  trn_ctx *ctx = detector_context(0x0008005A, 256);
  char name[64];
  char detail[320];
  int64_t peak = 128 + 2 * 128 + position - 4;
  int64_t target = peak + 9 * 128;
  int64_t leave =
      target / 3 + 18 + trn_model_acq_detect_latency(8, (int)(target % 3)) + 1;
  int64_t w_sum;
  double z_sum;
  int early;

  feed_pass(ctx, 1, 100, -1, 0, -1, 0);
  feed_pass(ctx, 2, 100, -1, 0, -1, 0);
  feed_pass(ctx, 3, 100, position, 1057, -1, 0);
  early = feed_pass(ctx, 4, 100, 37, 50000, -1, 0);
  early += feed_pass(ctx, 5, 100, 37, 50000, -1, 0);
  feed_symbols(ctx, peak, 8, 2000.0, 0.0, sts_signs, &w_sum, &z_sum);
  snprintf(name, sizeof(name), "acq_sts_fails_restart_pos%d", position);
  snprintf(detail, sizeof(detail),
           "candidates=%lld strong=%lld passed=%lld x=%lld (%.0f) W=%lld "
           "(%lld) origin=%lld resume=%lld state=%lld pending=%lld nco=%lld "
           "cfo=%lld",
           (long long)trn_trace(ctx, TRN_TRACE_CANDIDATES),
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_STRONG),
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_PASSED),
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_X_SUM),
           1.6467602581 * z_sum,
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_W_SUM),
           (long long)w_sum,
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_ORIGIN),
           (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_RESUME),
           (long long)trn_trace(ctx, TRN_TRACE_STATE),
           (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_CANDIDATE),
           (long long)trn_trace(ctx, TRN_TRACE_NCO_INDEX),
           (long long)trn_trace(ctx, TRN_TRACE_CFO_FREQ));
  check(early == 2 && trn_trace(ctx, TRN_TRACE_CANDIDATES) == 1 &&
            trn_acq_candidate(ctx, 0, TRN_CAND_STRONG) == 1 &&
            trn_acq_candidate(ctx, 0, TRN_CAND_PASSED) == 0 &&
            trn_acq_candidate(ctx, 0, TRN_CAND_W_SUM) == w_sum &&
            cordic_close(trn_acq_candidate(ctx, 0, TRN_CAND_X_SUM), z_sum, 3) &&
            trn_acq_candidate(ctx, 0, TRN_CAND_ORIGIN) == 768 &&
            trn_acq_candidate(ctx, 0, TRN_CAND_EVENT_INDEX) == peak + 9 * 128 + 1 &&
            trn_trace(ctx, TRN_TRACE_RESTART_ORIGIN) == 768 &&
            trn_unit_acq_query(ctx, TRN_UNIT_ACQ_RESUME) == 768 &&
            trn_trace(ctx, TRN_TRACE_STATE) == 1 &&
            !trn_unit_acq_query(ctx, TRN_UNIT_ACQ_CANDIDATE) &&
            !trn_unit_acq_query(ctx, TRN_UNIT_ACQ_DETECTED) &&
            trn_trace(ctx, TRN_TRACE_NCO_INDEX) == 0 &&
            trn_trace(ctx, TRN_TRACE_CFO_FREQ) == 0 &&
            trn_trace(ctx, TRN_TRACE_SEARCH_PASSES) == 0 &&
            trn_acq_candidate(ctx, 0, TRN_CAND_FOUND_CYCLE) == 511 / 3 + 32 &&
            trn_acq_candidate(ctx, 0, TRN_CAND_LEAVE_CYCLE) == leave &&
            trn_acq_testing_at(ctx, leave) && !trn_acq_testing_at(ctx, leave + 1),
        name, detail);
  trn_free(ctx);
}

/* The restart at the candidate starts a fresh search from O_r = 768 (pass 6
   of the stream): C is 0, pass 1 takes no decision, the thresholds are
   T[2] = 1644 and T[3] = 1056 of acq_threshold_passes, and with CONFIRM = 1
   a crossing at the old position in pass 2 starts the count at 1 */
static void test_restart_fresh(void) {
  trn_ctx *ctx = detector_context(0x0008105A, 256);
  char detail[320];
  int64_t w_sum;
  double z_sum;
  int64_t number1;
  int64_t t2;
  int64_t t3;
  int64_t confirm_after;
  int d1;
  int d2;
  int d3;
  int d4;

  feed_pass(ctx, 1, 100, -1, 0, -1, 0);
  feed_pass(ctx, 2, 100, 90, 5000, -1, 0);
  feed_pass(ctx, 3, 100, 90, 5000, -1, 0);
  confirm_after = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_CONFIRM);
  feed_pass(ctx, 4, 100, 90, 5000, -1, 0);
  feed_pass(ctx, 5, 100, 90, 5000, -1, 0);
  feed_symbols(ctx, 470, 8, 2000.0, 0.0, sts_signs, &w_sum, &z_sum);

  d1 = feed_pass(ctx, 6, 100, -1, 0, -1, 0);
  number1 = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_NUMBER);
  d2 = feed_pass(ctx, 7, 100, 90, 1645, -1, 0);
  t2 = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD);
  d3 = feed_pass(ctx, 8, 100, 37, 1057, -1, 0);
  t3 = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD);
  d4 = feed_pass(ctx, 9, 100, 37, 3000, -1, 0);
  snprintf(detail, sizeof(detail),
           "C after=%lld origin=%lld d=%d%d%d%d number1=%lld T2=%lld T3=%lld "
           "number=%lld peak=%lld",
           (long long)confirm_after,
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_ORIGIN), d1, d2, d3, d4,
           (long long)number1, (long long)t2, (long long)t3,
           (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_NUMBER),
           (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_PEAK_INDEX));
  check(confirm_after == 0 && trn_acq_candidate(ctx, 0, TRN_CAND_ORIGIN) == 768 &&
            !d1 && !d2 && !d3 && d4 && number1 == 1 && t2 == 1644 &&
            t3 == 1056 &&
            trn_unit_acq_query(ctx, TRN_UNIT_ACQ_NUMBER) == 4 &&
            trn_unit_acq_query(ctx, TRN_UNIT_ACQ_PEAK_INDEX) ==
                768 + 3 * 128 + 37 - 4,
        "acq_restart_fresh_search", detail);
  trn_free(ctx);
}

/* An up step at g = 700 during the test reaches past the restart origin
   O_r = 768 (R = 825), so pass 6 takes no decision, pass 7 is numbered 1
   and its 9000 is not tested, and pass 8 is pass 2 with
   T = 169 * 256 * 16839 >> 18 = 2779 */
static void test_restart_gain(void) {
  trn_ctx *ctx = candidate_context(0x0008005A);
  char detail[256];
  int64_t w_sum;
  double z_sum;
  int64_t number7;
  int d6;
  int d7;
  int d8;

  trn_unit_acq_tag(ctx, 700, 20626);
  feed_symbols(ctx, 470, 8, 2000.0, 0.0, sts_signs, &w_sum, &z_sum);
  d6 = feed_pass(ctx, 6, 100, 90, 50000, -1, 0);
  d7 = feed_pass(ctx, 7, 100, 37, 9000, -1, 0);
  number7 = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_NUMBER);
  d8 = feed_pass(ctx, 8, 100, 37, 2780, -1, 0);
  snprintf(detail, sizeof(detail),
           "origin=%lld d=%d%d%d number7=%lld T=%lld peak=%lld",
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_ORIGIN), d6, d7, d8,
           (long long)number7,
           (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD),
           (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_PEAK_INDEX));
  check(trn_acq_candidate(ctx, 0, TRN_CAND_ORIGIN) == 768 && !d6 && !d7 &&
            d8 && number7 == 1 &&
            trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD) == 2779 &&
            trn_unit_acq_query(ctx, TRN_UNIT_ACQ_PEAK_INDEX) ==
                128 + 7 * 128 + 37 - 4,
        "acq_restart_gain_step", detail);
  trn_free(ctx);
}

/* Two failed candidates and then a preamble in one attempt. Each pass after
   a restart counts from 1, so the candidates are found at the third pass
   fed after each test. The second candidate peaks at 128 + 20 * 128 + 86 =
   2774 and restarts the search at 2816 + 256 = 3072, and the third at
   5078 passes and restarts it at 5120 + 256 = 5376 */
static void test_two_restarts(void) {
  trn_ctx *ctx = candidate_context(0x0008005A);
  char detail[400];
  int64_t w_sum;
  double z_sum;
  int64_t x_sum;

  feed_symbols(ctx, 470, 8, 2000.0, 0.0, sts_signs, &w_sum, &z_sum);
  feed_pass(ctx, 19, 100, -1, 0, -1, 0);
  feed_pass(ctx, 20, 100, -1, 0, -1, 0);
  feed_pass(ctx, 21, 100, 90, 1057, -1, 0);
  feed_symbols(ctx, 2774, 8, 3000.0, 0.0, sts_signs + 8, &w_sum, &z_sum);
  feed_pass(ctx, 37, 100, -1, 0, -1, 0);
  feed_pass(ctx, 38, 100, -1, 0, -1, 0);
  feed_pass(ctx, 39, 100, 90, 1057, -1, 0);
  feed_symbols(ctx, 5078, 8, 1000.0, -0.3, NULL, &w_sum, &z_sum);
  x_sum = trn_acq_candidate(ctx, 2, TRN_CAND_X_SUM);
  snprintf(detail, sizeof(detail),
           "candidates=%lld peaks=%lld,%lld,%lld passed=%lld%lld%lld "
           "origins=%lld,%lld,%lld numbers=%lld,%lld,%lld x=%lld (%.0f) "
           "W=%lld (%lld) state=%lld passes=%lld",
           (long long)trn_trace(ctx, TRN_TRACE_CANDIDATES),
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_PEAK_INDEX),
           (long long)trn_acq_candidate(ctx, 1, TRN_CAND_PEAK_INDEX),
           (long long)trn_acq_candidate(ctx, 2, TRN_CAND_PEAK_INDEX),
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_PASSED),
           (long long)trn_acq_candidate(ctx, 1, TRN_CAND_PASSED),
           (long long)trn_acq_candidate(ctx, 2, TRN_CAND_PASSED),
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_ORIGIN),
           (long long)trn_acq_candidate(ctx, 1, TRN_CAND_ORIGIN),
           (long long)trn_acq_candidate(ctx, 2, TRN_CAND_ORIGIN),
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_PASS_NUMBER),
           (long long)trn_acq_candidate(ctx, 1, TRN_CAND_PASS_NUMBER),
           (long long)trn_acq_candidate(ctx, 2, TRN_CAND_PASS_NUMBER),
           (long long)x_sum, 1.6467602581 * z_sum,
           (long long)trn_acq_candidate(ctx, 2, TRN_CAND_W_SUM), (long long)w_sum,
           (long long)trn_trace(ctx, TRN_TRACE_STATE),
           (long long)trn_trace(ctx, TRN_TRACE_SEARCH_PASSES));

  /* The coherent origin of the detection is 5078 - 32 + 17 * 128, the first
     repetition at least P after the load at 5078 + 9 * 128 + 768 */
  check(trn_trace(ctx, TRN_TRACE_CANDIDATES) == 3 &&
            trn_acq_candidate(ctx, 0, TRN_CAND_PEAK_INDEX) == 470 &&
            trn_acq_candidate(ctx, 1, TRN_CAND_PEAK_INDEX) == 2774 &&
            trn_acq_candidate(ctx, 2, TRN_CAND_PEAK_INDEX) == 5078 &&
            !trn_acq_candidate(ctx, 0, TRN_CAND_PASSED) &&
            !trn_acq_candidate(ctx, 1, TRN_CAND_PASSED) &&
            trn_acq_candidate(ctx, 2, TRN_CAND_PASSED) &&
            trn_acq_candidate(ctx, 0, TRN_CAND_ORIGIN) == 768 &&
            trn_acq_candidate(ctx, 1, TRN_CAND_ORIGIN) == 3072 &&
            trn_acq_candidate(ctx, 2, TRN_CAND_ORIGIN) == 5376 &&
            trn_acq_candidate(ctx, 1, TRN_CAND_PASS_NUMBER) == 3 &&
            trn_acq_candidate(ctx, 2, TRN_CAND_PASS_NUMBER) == 3 &&
            trn_acq_candidate(ctx, 2, TRN_CAND_W_SUM) == w_sum &&
            cordic_close(x_sum, z_sum, 3) &&
            trn_trace(ctx, TRN_TRACE_STATE) == 3 &&
            trn_trace(ctx, TRN_TRACE_PEAK_INDEX) == 5078 &&
            trn_trace(ctx, TRN_TRACE_SEARCH_PASSES) == 39 &&
            trn_trace(ctx, TRN_TRACE_RESTART_ORIGIN) == 5376 &&
            trn_trace(ctx, TRN_TRACE_COH_ORIGIN) == 5078 - 32 + 17 * 128,
        "acq_two_restarts", detail);
  trn_free(ctx);
}

/* With N of 1 and of 0 (taken as 1) a strong candidate is tested on the
   quarter sums at t[2] alone. Quarters that turn by half a turn each
   repeat: Zq = (-1790000, -330000) against Wq = 4080000, a ratio
   2|Zq| / Wq of 0.892. Quarters 1000, 1000, -1000, 1000 give Zq = -10^6
   against Wq = 6 * 10^6, a ratio of 0.333, and fail. */
static void test_single_symbol(void) {
  static const int turning_i[4] = {900, -700, 800, -600};
  static const int turning_q[4] = {-300, 500, 100, -200};
  static const int flipped[4] = {1000, 1000, -1000, 1000};
  int32_t w_i[17] = {0};
  int32_t w_q[17] = {0};
  int64_t x_sum = -1;
  int64_t w_sum = -1;
  int field;
  int ok = 1;
  char detail[400] = "";
  trn_ctx *ctx;

  for (field = 0; field < 2; field++) {
    ctx = candidate_context(field ? 0x0001005Au : 0x0000005Au);
    trn_unit_acq_output(ctx, 470 + 2 * 128, 500, -400, turning_i, turning_q);
    if (trn_trace(ctx, TRN_TRACE_CANDIDATES) != 1 ||
        trn_acq_candidate(ctx, 0, TRN_CAND_STRONG) != 1 ||
        trn_acq_candidate(ctx, 0, TRN_CAND_PASSED) != 1 ||
        !cordic_close(trn_acq_candidate(ctx, 0, TRN_CAND_X_SUM),
                      hypot(1790000.0, 330000.0), 1) ||
        trn_acq_candidate(ctx, 0, TRN_CAND_W_SUM) != 4080000 ||
        trn_acq_candidate(ctx, 0, TRN_CAND_EVENT_INDEX) != 470 + 2 * 128 ||
        trn_trace(ctx, TRN_TRACE_STATE) != 3 ||
        trn_trace(ctx, TRN_TRACE_NCO_INDEX) != 470 + 2 * 128 + 768)
      ok = 0;
    snprintf(detail + strlen(detail), sizeof(detail) - strlen(detail),
             "N field %d: candidates=%lld passed=%lld x=%lld W=%lld "
             "state=%lld; ",
             field, (long long)trn_trace(ctx, TRN_TRACE_CANDIDATES),
             (long long)trn_acq_candidate(ctx, 0, TRN_CAND_PASSED),
             (long long)trn_acq_candidate(ctx, 0, TRN_CAND_X_SUM),
             (long long)trn_acq_candidate(ctx, 0, TRN_CAND_W_SUM),
             (long long)trn_trace(ctx, TRN_TRACE_STATE));
    trn_free(ctx);
  }

  ctx = candidate_context(0x0001005Au);
  trn_unit_acq_output(ctx, 470 + 2 * 128, 2000, 0, flipped, NULL);
  if (trn_acq_candidate(ctx, 0, TRN_CAND_PASSED) != 0 ||
      trn_acq_candidate(ctx, 0, TRN_CAND_W_SUM) != 6000000 ||
      !cordic_close(trn_acq_candidate(ctx, 0, TRN_CAND_X_SUM), 1e6, 1) ||
      trn_trace(ctx, TRN_TRACE_STATE) != 1)
    ok = 0;
  snprintf(detail + strlen(detail), sizeof(detail) - strlen(detail),
           "flipped: passed=%lld W=%lld state=%lld; ",
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_PASSED),
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_W_SUM),
           (long long)trn_trace(ctx, TRN_TRACE_STATE));
  trn_free(ctx);

  /* The rule alone: N = 2 fails on symbols of unequal magnitude
     (|Z[1]| = 100,000 against W[1] = 1,010,000) */
  w_i[2] = 1000;
  w_i[3] = -100;
  if (trn_model_acq_preamble(w_i, w_q, 0, 0, 0, 2, &x_sum, &w_sum) ||
      w_sum != 1010000)
    ok = 0;
  check(ok, "acq_single_symbol_quarters", detail);
}

/* Feed the carrier outputs of a candidate as feed_symbols does, with w[i] =
   3 y / 4 real, and the quarter sums of row i - 2 at t[i] */
static void feed_quarter_symbols(trn_ctx *ctx, int64_t peak, int symbols,
                                 int y, const int quarters[][4]) {
  int i;
  for (i = 2; i <= symbols + 1; i++) {
    int64_t t = peak + (int64_t)i * 128;
    trn_unit_acq_output(ctx, t - 1, y / 2, 0, NULL, NULL);
    trn_unit_acq_output(ctx, t, y, 0, quarters ? quarters[i - 2] : NULL, NULL);
    trn_unit_acq_output(ctx, t + 1, y / 2, 0, NULL, NULL);
  }
}

/* The quarter products join the symbol products for N = 2 to 4 and stay out
   from N = 5 on, worked by hand on real sums. Symbols of 1000 give
   Z[1] = (N - 1) * 10^6, Z[2] = (N - 2) * 10^6 and Z[4] = (N - 4) * 10^6
   with W[D] twice that, a ratio of 1 on their own. Quarter rows
   (1000, 1000, -1000, 1000), (1000, 1000, 1000, 1000) and
   (1000, -1000, 1000, 1000) give Zq = -10^6 + 3 * 10^6 - 10^6 = 10^6 and
   Wq = 18 * 10^6. */
static void test_quarter_products(void) {
  static const int rows[3][4] = {
      {1000, 1000, -1000, 1000}, {1000, 1000, 1000, 1000}, {1000, -1000, 1000, 1000}};
  int32_t w_i[17] = {0};
  int32_t w_q[17] = {0};
  int64_t x[6];
  int64_t w[6];
  int pass[6];
  int i;
  int ok;
  char detail[600];
  trn_ctx *alone;
  trn_ctx *joined;

  for (i = 2; i <= 6; i++) w_i[i] = 1000;
  pass[0] = trn_model_acq_preamble(w_i, w_q, 0, 0, 0, 3, &x[0], &w[0]);
  pass[1] = trn_model_acq_preamble(w_i, w_q, 1000000, 0, 18000000, 3, &x[1],
                                   &w[1]);
  pass[2] = trn_model_acq_preamble(w_i, w_q, 0, 0, 24000000, 4, &x[2], &w[2]);
  pass[3] = trn_model_acq_preamble(w_i, w_q, 0, 0, 1000000000000ll, 5, &x[3],
                                   &w[3]);
  pass[4] = trn_model_acq_preamble(w_i, w_q, 3000000, 0, 6000000, 1, &x[4],
                                   &w[4]);
  pass[5] = trn_model_acq_preamble(w_i, w_q, 1000000, 0, 6000000, 1, &x[5],
                                   &w[5]);

  /* N = 3 through the candidate path, w = 750, where the symbols alone have
     W = 4 * 562500 + 2 * 562500 = 3375000 */
  alone = candidate_context(0x0003005Au);
  feed_quarter_symbols(alone, 470, 3, 1000, NULL);
  joined = candidate_context(0x0003005Au);
  feed_quarter_symbols(joined, 470, 3, 1000, rows);
  snprintf(detail, sizeof(detail),
           "N=3 alone %d x=%lld W=%lld, with Zq %d x=%lld W=%lld, N=4 %d "
           "x=%lld W=%lld, N=5 %d W=%lld, N=1 %d%d W=%lld,%lld, candidates "
           "alone %lld W=%lld joined %lld W=%lld",
           pass[0], (long long)x[0], (long long)w[0], pass[1], (long long)x[1],
           (long long)w[1], pass[2], (long long)x[2], (long long)w[2], pass[3],
           (long long)w[3], pass[4], pass[5], (long long)w[4], (long long)w[5],
           (long long)trn_acq_candidate(alone, 0, TRN_CAND_PASSED),
           (long long)trn_acq_candidate(alone, 0, TRN_CAND_W_SUM),
           (long long)trn_acq_candidate(joined, 0, TRN_CAND_PASSED),
           (long long)trn_acq_candidate(joined, 0, TRN_CAND_W_SUM));
  ok = pass[0] && w[0] == 6000000 && cordic_close(x[0], 3e6, 2) &&
       !pass[1] && w[1] == 24000000 && cordic_close(x[1], 4e6, 3) &&
       !pass[2] && w[2] == 34000000 && cordic_close(x[2], 5e6, 3) &&
       pass[3] && w[3] == 16000000 && cordic_close(x[3], 8e6, 3) &&
       pass[4] && w[4] == 6000000 && cordic_close(x[4], 3e6, 1) &&
       !pass[5] && w[5] == 6000000 && cordic_close(x[5], 1e6, 1) &&
       trn_acq_candidate(alone, 0, TRN_CAND_PASSED) == 1 &&
       trn_acq_candidate(alone, 0, TRN_CAND_W_SUM) == 3375000 &&
       trn_trace(alone, TRN_TRACE_STATE) == 3 &&
       trn_acq_candidate(joined, 0, TRN_CAND_PASSED) == 0 &&
       trn_acq_candidate(joined, 0, TRN_CAND_W_SUM) == 3375000 + 18000000 &&
       trn_trace(joined, TRN_TRACE_STATE) == 1;
  check(ok, "acq_quarter_products", detail);
  trn_free(alone);
  trn_free(joined);
}

/* Push cycle of acq_detect for a candidate of P = 128 with N = 8, and of
   the candidate found at the end of the pass that ends with element e: the
   element is on acq_mag 18 cycles after push e / 3, returned 10 cycles later
   and gives the candidate 4 cycles after that */
static int64_t unit_detect_cycle(int64_t peak) {
  int64_t target = peak + 9 * 128;
  return target / 3 + 18 + trn_model_acq_detect_latency(8, (int)(target % 3));
}

static int64_t unit_found_cycle(int64_t end) { return end / 3 + 18 + 10 + 4; }

/* A far crossing confirmed while the candidate at position 90 is under test
   replaces it. The first candidate ends its pass at element 511 and restarts
   the search at 768, whose pass 2 (pass 7 of the stream, T[2] = 1644)
   crosses at a position 17 after or 17 before it. The new candidate restarts
   the search at 1024 + 256 = 1280, and acq_testing stays high from one to
   the other. */
static void test_candidate_replaced(int position) {
  trn_ctx *ctx = candidate_context(0x0008005A);
  char name[64];
  char detail[400];
  int64_t peak = 896 + position - 4;
  int64_t first_found = unit_found_cycle(511);
  int64_t found = unit_found_cycle(1023);
  int64_t detect = unit_detect_cycle(peak);
  int64_t w_sum;
  double z_sum;
  int64_t count6;

  trn_unit_acq_output(ctx, 470 + 2 * 128 - 1, 1000, 0, NULL, NULL);
  trn_unit_acq_output(ctx, 470 + 2 * 128, 2000, 0, NULL, NULL);
  trn_unit_acq_output(ctx, 470 + 2 * 128 + 1, 1000, 0, NULL, NULL);
  feed_pass(ctx, 6, 100, -1, 0, -1, 0);
  count6 = trn_trace(ctx, TRN_TRACE_CANDIDATES);
  feed_pass(ctx, 7, 100, position, 1645, -1, 0);
  feed_symbols(ctx, peak, 8, 2000.0, 0.1, NULL, &w_sum, &z_sum);
  snprintf(name, sizeof(name), "acq_candidate_replaced_pos%d", position);
  snprintf(detail, sizeof(detail),
           "candidates=%lld,%lld first replaced=%lld passed=%lld cycles "
           "%lld to %lld, second peak=%lld cycles %lld to %lld W=%lld (%lld) "
           "origin=%lld, state=%lld nco=%lld testing %d%d%d%d%d%d",
           (long long)count6, (long long)trn_trace(ctx, TRN_TRACE_CANDIDATES),
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_REPLACED),
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_PASSED),
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_FOUND_CYCLE),
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_LEAVE_CYCLE),
           (long long)trn_acq_candidate(ctx, 1, TRN_CAND_PEAK_INDEX),
           (long long)trn_acq_candidate(ctx, 1, TRN_CAND_FOUND_CYCLE),
           (long long)trn_acq_candidate(ctx, 1, TRN_CAND_LEAVE_CYCLE),
           (long long)trn_acq_candidate(ctx, 1, TRN_CAND_W_SUM),
           (long long)w_sum,
           (long long)trn_acq_candidate(ctx, 1, TRN_CAND_ORIGIN),
           (long long)trn_trace(ctx, TRN_TRACE_STATE),
           (long long)trn_trace(ctx, TRN_TRACE_NCO_INDEX),
           trn_acq_testing_at(ctx, first_found),
           trn_acq_testing_at(ctx, first_found + 1),
           trn_acq_testing_at(ctx, found),
           trn_acq_testing_at(ctx, found + 1),
           trn_acq_testing_at(ctx, detect),
           trn_acq_testing_at(ctx, detect + 1));
  check(count6 == 1 && trn_trace(ctx, TRN_TRACE_CANDIDATES) == 2 &&
            trn_acq_candidate(ctx, 0, TRN_CAND_REPLACED) == 1 &&
            trn_acq_candidate(ctx, 0, TRN_CAND_PASSED) == 0 &&
            trn_acq_candidate(ctx, 0, TRN_CAND_FOUND_CYCLE) == first_found &&
            trn_acq_candidate(ctx, 0, TRN_CAND_LEAVE_CYCLE) == found &&
            trn_acq_candidate(ctx, 1, TRN_CAND_PEAK_INDEX) == peak &&
            trn_acq_candidate(ctx, 1, TRN_CAND_FOUND_CYCLE) == found &&
            trn_acq_candidate(ctx, 1, TRN_CAND_LEAVE_CYCLE) == detect &&
            trn_acq_candidate(ctx, 1, TRN_CAND_PASSED) == 1 &&
            trn_acq_candidate(ctx, 1, TRN_CAND_W_SUM) == w_sum &&
            trn_acq_candidate(ctx, 1, TRN_CAND_ORIGIN) == 1280 &&
            trn_trace(ctx, TRN_TRACE_RESTART_ORIGIN) == 1280 &&
            trn_trace(ctx, TRN_TRACE_STATE) == 3 &&
            trn_trace(ctx, TRN_TRACE_PEAK_INDEX) == peak &&
            trn_trace(ctx, TRN_TRACE_NCO_INDEX) == peak + 9 * 128 + 768 &&
            !trn_acq_testing_at(ctx, first_found) &&
            trn_acq_testing_at(ctx, first_found + 1) &&
            trn_acq_testing_at(ctx, found) &&
            trn_acq_testing_at(ctx, found + 1) &&
            trn_acq_testing_at(ctx, detect) &&
            !trn_acq_testing_at(ctx, detect + 1),
        name, detail);
  trn_free(ctx);
}

/* With CONFIRM = 1, a crossing confirmed at distance 16 (position 106) or
   P - 16 (position 74) from the candidate under test is left alone: no
   candidate, no restart, and C goes on to 2. After the candidate fails, the
   next pass end with C >= 2, pass 4 of the restarted search with
   T[4] = 107 * 256 * 7190 >> 18 = 751, gives the candidate at
   1152 + position - 4 with its own restart at 1280 + 256 = 1536. */
static void test_candidate_near(int position) {
  trn_ctx *ctx = detector_context(0x0008105A, 256);
  char name[64];
  char detail[400];
  int64_t w_sum;
  double z_sum;
  int64_t confirm8;
  int64_t origin8;
  int64_t count8;
  int d9;

  feed_pass(ctx, 1, 100, -1, 0, -1, 0);
  feed_pass(ctx, 2, 100, 90, 1645, -1, 0);
  feed_pass(ctx, 3, 100, 90, 1057, -1, 0);
  feed_pass(ctx, 6, 100, -1, 0, -1, 0);
  feed_pass(ctx, 7, 100, position, 1645, -1, 0);
  feed_pass(ctx, 8, 100, position, 1057, -1, 0);
  count8 = trn_trace(ctx, TRN_TRACE_CANDIDATES);
  confirm8 = trn_unit_acq_query(ctx, TRN_UNIT_ACQ_CONFIRM);
  origin8 = trn_trace(ctx, TRN_TRACE_RESTART_ORIGIN);
  feed_symbols(ctx, 470, 8, 2000.0, 0.0, sts_signs, &w_sum, &z_sum);
  d9 = feed_pass(ctx, 9, 100, position, 752, -1, 0);
  snprintf(name, sizeof(name), "acq_candidate_near_pos%d", position);
  snprintf(detail, sizeof(detail),
           "candidates=%lld d9=%d C8=%lld origin8=%lld candidates=%lld first "
           "passed=%lld second peak=%lld origin=%lld T=%lld",
           (long long)count8, d9, (long long)confirm8, (long long)origin8,
           (long long)trn_trace(ctx, TRN_TRACE_CANDIDATES),
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_PASSED),
           (long long)trn_acq_candidate(ctx, 1, TRN_CAND_PEAK_INDEX),
           (long long)trn_acq_candidate(ctx, 1, TRN_CAND_ORIGIN),
           (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD));
  check(count8 == 1 && d9 && confirm8 == 2 && origin8 == 768 &&
            trn_trace(ctx, TRN_TRACE_CANDIDATES) == 2 &&
            trn_acq_candidate(ctx, 0, TRN_CAND_PASSED) == 0 &&
            trn_acq_candidate(ctx, 0, TRN_CAND_REPLACED) == 0 &&
            trn_acq_candidate(ctx, 1, TRN_CAND_PEAK_INDEX) ==
                1152 + position - 4 &&
            trn_acq_candidate(ctx, 1, TRN_CAND_PASS_NUMBER) == 4 &&
            trn_acq_candidate(ctx, 1, TRN_CAND_ORIGIN) == 1536 &&
            trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD) == 751,
        name, detail);
  trn_free(ctx);
}

/* A candidate is strong when Emax >= 4 M of its pass. Pass 3 of sums 300
   with 1227 or 1228 at position 90 crosses T[3] = 100 * 256 * 9655 >> 18
   = 942 and has M = (127 * 300 + E) * 2^17 >> 24 = 307, so 1227 is weak and
   passes untested on STS symbols with x and W zero, while 1228 is strong
   and fails on them */
static void test_weak_candidate(void) {
  char detail[400] = "";
  int ok = 1;
  int sum;

  for (sum = 1227; sum <= 1228; sum++) {
    trn_ctx *ctx = detector_context(0x0008005A, 256);
    int strong = sum == 1228;
    int64_t w_sum;
    double z_sum;
    feed_pass(ctx, 1, 100, -1, 0, -1, 0);
    feed_pass(ctx, 2, 100, -1, 0, -1, 0);
    feed_pass(ctx, 3, 300, 90, (uint32_t)sum, -1, 0);
    feed_symbols(ctx, 470, 8, 2000.0, 0.0, sts_signs, &w_sum, &z_sum);
    if (trn_trace(ctx, TRN_TRACE_CANDIDATES) != 1 ||
        trn_unit_acq_query(ctx, TRN_UNIT_ACQ_FLOOR) != 307 ||
        trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD) != 942 ||
        trn_acq_candidate(ctx, 0, TRN_CAND_STRONG) != strong ||
        trn_acq_candidate(ctx, 0, TRN_CAND_PASSED) != !strong ||
        (!strong && (trn_acq_candidate(ctx, 0, TRN_CAND_X_SUM) != 0 ||
                     trn_acq_candidate(ctx, 0, TRN_CAND_W_SUM) != 0)) ||
        (strong && trn_acq_candidate(ctx, 0, TRN_CAND_W_SUM) != w_sum) ||
        trn_trace(ctx, TRN_TRACE_STATE) != (strong ? 1 : 3))
      ok = 0;
    snprintf(detail + strlen(detail), sizeof(detail) - strlen(detail),
             "Emax %d: M=%lld T=%lld strong=%lld passed=%lld x=%lld W=%lld "
             "state=%lld; ",
             sum, (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_FLOOR),
             (long long)trn_unit_acq_query(ctx, TRN_UNIT_ACQ_THRESHOLD),
             (long long)trn_acq_candidate(ctx, 0, TRN_CAND_STRONG),
             (long long)trn_acq_candidate(ctx, 0, TRN_CAND_PASSED),
             (long long)trn_acq_candidate(ctx, 0, TRN_CAND_X_SUM),
             (long long)trn_acq_candidate(ctx, 0, TRN_CAND_W_SUM),
             (long long)trn_trace(ctx, TRN_TRACE_STATE));
    trn_free(ctx);
  }
  check(ok, "acq_weak_candidate_untested", detail);
}

/* The ratio 274 / 512 of the rule, on two symbols of 1,000 and b where the
   ratio x / W = 1000b / (10^6 + b^2) times the CORDIC gain is 274.40 / 512
   for b = 370 and 273.83 / 512 for b = 369. Three and nine equal symbols use
   the lags 1 and 2 (6 * 10^6) and 1, 2, 4 and 8 (42 * 10^6). */
static void test_preamble_ratio(void) {
  int32_t w_i[17] = {0};
  int32_t w_q[17] = {0};
  int64_t x_low;
  int64_t x_high;
  int64_t x_three;
  int64_t x_nine;
  int64_t w_low;
  int64_t w_high;
  int64_t w_three;
  int64_t w_nine;
  int low;
  int high;
  int three;
  int nine;
  int i;
  char detail[320];

  w_i[2] = 1000;
  w_i[3] = 369;
  low = trn_model_acq_preamble(w_i, w_q, 0, 0, 0, 2, &x_low, &w_low);
  w_i[3] = 370;
  high = trn_model_acq_preamble(w_i, w_q, 0, 0, 0, 2, &x_high, &w_high);
  for (i = 2; i <= 10; i++) w_i[i] = 1000;
  three = trn_model_acq_preamble(w_i, w_q, 0, 0, 0, 3, &x_three, &w_three);
  nine = trn_model_acq_preamble(w_i, w_q, 0, 0, 0, 9, &x_nine, &w_nine);
  snprintf(detail, sizeof(detail),
           "b=369: %d x=%lld W=%lld, b=370: %d x=%lld W=%lld, N=3: %d x=%lld "
           "W=%lld, N=9: %d x=%lld W=%lld",
           low, (long long)x_low, (long long)w_low, high, (long long)x_high,
           (long long)w_high, three, (long long)x_three, (long long)w_three,
           nine, (long long)x_nine, (long long)w_nine);
  check(!low && high && w_low == 1136161 && w_high == 1136900 &&
            cordic_close(x_low, 369000.0, 1) && cordic_close(x_high, 370000.0, 1) &&
            three && w_three == 6000000 && cordic_close(x_three, 3e6, 2) &&
            nine && w_nine == 42000000 && cordic_close(x_nine, 21e6, 4),
        "acq_preamble_ratio", detail);
}

/* A W sum below 1,024 fails whatever the ratio: all-zero symbols, two
   symbols (22, 7) and (21, 7) with W = 1,023 and 2|Z| / W near 1, and
   two symbols (16, 16) with W = 1,024, which pass. N = 1 fails on zero
   quarter sums, and Zq = 16 fails against Wq = 1,024 (x of about 26
   against 548). */
static void test_preamble_floor(void) {
  int32_t w_i[17] = {0};
  int32_t w_q[17] = {0};
  int64_t x_zero;
  int64_t w_zero;
  int64_t x_below;
  int64_t w_below;
  int64_t x_at;
  int64_t w_at;
  int zero;
  int single;
  int below;
  int at;
  char detail[320];

  zero = trn_model_acq_preamble(w_i, w_q, 0, 0, 0, 2, &x_zero, &w_zero);
  single = trn_model_acq_preamble(w_i, w_q, 0, 0, 0, 1, NULL, NULL);
  single += 2 * trn_model_acq_preamble(w_i, w_q, 16, 0, 1024, 1, NULL, NULL);

  /* Take W one below the floor, then at it */
  w_i[2] = 22;
  w_q[2] = 7;
  w_i[3] = 21;
  w_q[3] = 7;
  below = trn_model_acq_preamble(w_i, w_q, 0, 0, 0, 2, &x_below, &w_below);
  w_i[2] = 16;
  w_q[2] = 16;
  w_i[3] = 16;
  w_q[3] = 16;
  at = trn_model_acq_preamble(w_i, w_q, 0, 0, 0, 2, &x_at, &w_at);
  snprintf(detail, sizeof(detail),
           "W=0: %d x=%lld W=%lld, N=1: %d, W=1023: %d x=%lld W=%lld, "
           "W=1024: %d x=%lld W=%lld",
           zero, (long long)x_zero, (long long)w_zero, single, below,
           (long long)x_below, (long long)w_below, at, (long long)x_at,
           (long long)w_at);
  check(!zero && w_zero == 0 && single == 0 && !below && w_below == 1023 &&
            512 * x_below >= 274 * w_below && at && w_at == 1024,
        "acq_preamble_floor", detail);
}

/* The accumulator starts a search pass 0 at a restart origin: outputs before
   it keep the old passes, the origin writes its magnitude, and later passes
   leak from there (P = 128, k = 5, restart at 1024) */
static void test_pac_search_restart(void) {
  trn_ctx *ctx = trn_new();
  int64_t n;
  int64_t before = -1;
  int64_t at = -1;
  int64_t after = -1;
  int64_t position = -1;
  int64_t early = -1;
  char detail[200];

  trn_set_reg(ctx, 0x014, 16u);
  trn_set_reg(ctx, 0x060, 0x0008005Au);
  trn_unit_pac_arm(ctx);
  for (n = 128; n < 1024 + 256; n++) {
    int mag = (n % 128 == 5) ? 1000 : 10;
    if (n == 900) trn_unit_pac_srch_restart(ctx, 1024);
    trn_unit_pac_output(ctx, n, 0, 0, (uint32_t)mag, (uint64_t)n * 64u);
    if (n == 128 + 5) early = trn_unit_pac_query(ctx, TRN_UNIT_SEARCH_SUM);
    if (n == 896 + 5) before = trn_unit_pac_query(ctx, TRN_UNIT_SEARCH_SUM);
    if (n == 1024 + 5) {
      at = trn_unit_pac_query(ctx, TRN_UNIT_SEARCH_SUM);
      position = trn_unit_pac_query(ctx, TRN_UNIT_SEARCH_POSITION);
    }
    if (n == 1152 + 5) after = trn_unit_pac_query(ctx, TRN_UNIT_SEARCH_SUM);
  }

  /* Pass 6 of the first origin holds 1000 * (1 - (31/32)^7) * 32 rounded by
     the floor shifts, the restart pass 1000 and the next 1000 - 31 + 1000 */
  snprintf(detail, sizeof(detail),
           "first=%lld before=%lld at=%lld position=%lld after=%lld", (long long)early,
           (long long)before, (long long)at, (long long)position, (long long)after);
  check(early == 1000 && before > 6000 && at == 1000 && position == 5 &&
            after == 1000 - (1000 >> 5) + 1000,
        "pac_search_restart", detail);
  trn_free(ctx);
}

/* Add an STS of random-sign pulses every 16 samples from sample start */
static void add_sts(frame *f, double start, int pulses, double amplitude) {
  int j;
  for (j = 0; j < pulses; j++)
    add_pulse(f, start + 16.0 * j, uniform() < 0.5 ? -amplitude : amplitude,
              0.0);
}

/* An attempt armed in the STS of an earlier frame drops every candidate
   that the STS gives and receives the next frame, which starts 1,500
   samples after the last STS pulse. With N = 1 the first STS candidate is
   strong and fails the quarter test. A later one on the STS can pass it,
   and then the preamble check ends the attempt with one symbol committed. */
static void test_sts_then_frame(int length, int s16, int symbols_field) {
  frame_cfg c;
  frame f;
  run_result r;
  trn_ctx *ctx = trn_new();
  char name[64];
  char detail[400];
  int spread = s16 ? 16 : 4;
  int period = 2 * length * spread;
  int pulses = 4096;
  int total;
  int64_t expect;
  int64_t got;
  int64_t candidates;
  int64_t failed_first;
  int64_t last_pass;

  default_frame(&c, length, s16, 40u + (unsigned)length);
  c.noise = 1.0;
  c.delay = 16.0 * pulses + 1500.0;
  total = (int)c.delay + (c.symbols + 8) * period + 40000;
  make_frame(&c, &f, total);
  add_sts(&f, 0.0, pulses, c.amplitude);
  program(ctx, &c);
  trn_set_reg(ctx, 0x060, (trn_get_reg(ctx, 0x060) & ~0xF0000u) |
                              ((uint32_t)symbols_field << 16));
  run_frame(ctx, &c, &f, 1000000, &r, 16);

  expect = 1000000 + (int64_t)llround(f.marker * 64.0);
  got = (int64_t)report_ts(&r);
  candidates = trn_trace(ctx, TRN_TRACE_CANDIDATES);
  failed_first = candidates > 0 && !trn_acq_candidate(ctx, 0, TRN_CAND_PASSED);
  last_pass = candidates > 0 &&
              trn_acq_candidate(ctx, (int)candidates - 1, TRN_CAND_PASSED);
  snprintf(name, sizeof(name), "sts_then_frame_L%d_S%d_N%d", length, spread,
           symbols_field);
  snprintf(detail, sizeof(detail),
           "code=%u state=%u passes=%lld N=%lld candidates=%lld first %s peak "
           "%lld, last %s peak %lld, restart origin %lld, ts err=%lld",
           r.words[0] & 0xF, (r.words[0] >> 4) & 0xF,
           (long long)trn_trace(ctx, TRN_TRACE_PASSES),
           (long long)trn_trace(ctx, TRN_TRACE_COMMITS), (long long)candidates,
           failed_first ? "failed" : "passed",
           (long long)trn_acq_candidate(ctx, 0, TRN_CAND_PEAK_INDEX),
           last_pass ? "passed" : "failed",
           (long long)trn_acq_candidate(ctx, (int)candidates - 1,
                                        TRN_CAND_PEAK_INDEX),
           (long long)trn_trace(ctx, TRN_TRACE_RESTART_ORIGIN),
           (long long)(got - expect));
  if (symbols_field == 1)
    check(r.done && failed_first &&
              trn_acq_candidate(ctx, 0, TRN_CAND_STRONG) &&
              trn_acq_candidate(ctx, 0, TRN_CAND_PEAK_INDEX) < 16 * pulses &&
              last_pass &&
              (((r.words[0] & 0xF) == 0 &&
                llabs((long long)(got - expect)) <= 64) ||
               ((r.words[0] & 0xFF) == 0x32 &&
                trn_acq_candidate(ctx, (int)candidates - 1,
                                  TRN_CAND_STRONG) &&
                trn_acq_candidate(ctx, (int)candidates - 1,
                                  TRN_CAND_PEAK_INDEX) < 16 * pulses &&
                trn_trace(ctx, TRN_TRACE_COMMITS) == 1)),
          name, detail);
  else
    check(r.done && (r.words[0] & 0xF) == 0 && failed_first && last_pass &&
              trn_acq_candidate(ctx, (int)candidates - 1,
                                TRN_CAND_PEAK_INDEX) > 16 * pulses &&
              llabs((long long)(got - expect)) <= 64,
          name, detail);
  free(f.x_i);
  free(f.x_q);
  trn_free(ctx);
}

/* Run a clean frame at delay with the acquisition timeout given, and return
   the push cycle of its acq_detect from the first candidate (the pins lead
   acq_mf_i by 18 cycles), or -1 without a candidate. levels gets acq_testing
   in the cycle of the candidate, the cycle after it, the acq_detect cycle
   and the cycle after that, where the candidate cycle follows the push of
   the element that ends its pass by 18 + 10 + 4 cycles. */
static int64_t race_run(int length, int s16, int symbols, double delay,
                        unsigned timeout, run_result *r, int *levels) {
  frame_cfg c;
  frame f;
  trn_ctx *ctx = trn_new();
  int period = 2 * length * (s16 ? 16 : 4);
  int64_t target = -1;
  int64_t detect = -1;

  default_frame(&c, length, s16, 70u + (unsigned)length);
  c.delay = delay;
  c.cfo = 2e-5;
  make_frame(&c, &f, (int)delay + (c.symbols + 8) * period + 40000);
  program(ctx, &c);
  trn_set_reg(ctx, 0x060, (trn_get_reg(ctx, 0x060) & ~0xF0000u) |
                              ((uint32_t)symbols << 16));
  trn_set_reg(ctx, 0x068, timeout);
  run_frame(ctx, &c, &f, 1000000, r, 16);
  if (trn_trace(ctx, TRN_TRACE_CANDIDATES) > 0) {
    int64_t found = trn_acq_candidate(ctx, 0, TRN_CAND_END_INDEX) / 3 + 32;
    target = trn_acq_candidate(ctx, 0, TRN_CAND_PEAK_INDEX) +
             (int64_t)(symbols + 1) * period;
    detect = target / 3 + 18 +
             trn_model_acq_detect_latency(symbols, (int)(target % 3));
    if (levels) {
      levels[0] = trn_acq_testing_at(ctx, found);
      levels[1] = trn_acq_testing_at(ctx, found + 1);
      levels[2] = trn_acq_testing_at(ctx, detect);
      levels[3] = trn_acq_testing_at(ctx, detect + 1);
    }
  }
  free(f.x_i);
  free(f.x_q);
  trn_free(ctx);
  return detect;
}

/* An acquisition timeout that falls due in the acq_detect cycle 256 T is
   deferred, because acq_testing is high in that cycle, and the detection
   wins, as it does one cycle earlier. The frame is moved by whole cycles
   until its detection lands on the cycle of the timeout (push 256 T - 7,
   because the pins of push 0 are 7 cycles after seq_start). acq_testing
   rises in the cycle after the candidate and falls after acq_detect. */
static void test_detect_race(int length, int s16, int symbols,
                             double delay) {
  run_result tie;
  run_result early;
  char name[64];
  char detail[400];
  int levels[4] = {-1, -1, -1, -1};
  int64_t cycle = race_run(length, s16, symbols, delay, 0, &tie, NULL);
  int64_t tie_cycle = -1;
  int64_t early_cycle = -1;
  unsigned timeout = (unsigned)((cycle + 7) / 256 + 1);
  int step;

  for (step = 0; step < 4 && cycle >= 0; step++) {
    delay += 3.0 * (double)(256 * (int64_t)timeout - 7 - cycle);
    cycle = race_run(length, s16, symbols, delay, 0, &tie, NULL);
    if (cycle == 256 * (int64_t)timeout - 7) break;
  }
  tie_cycle = race_run(length, s16, symbols, delay, timeout, &tie, levels);
  early_cycle = race_run(length, s16, symbols, delay - 3.0, timeout, &early,
                         NULL);
  snprintf(name, sizeof(name), "acq_detect_timeout_race_L%d_N%d", length,
           symbols);
  snprintf(detail, sizeof(detail),
           "TIMEOUT %u (push %lld): detect at push %lld code %u state %u cfo "
           "%06x, one cycle earlier at %lld code %u state %u cfo %06x, "
           "acq_testing %d%d%d%d",
           timeout, (long long)(256 * (int64_t)timeout - 7),
           (long long)tie_cycle, tie.words[0] & 0xF, (tie.words[0] >> 4) & 0xF,
           tie.words[3] >> 8, (long long)early_cycle, early.words[0] & 0xF,
           (early.words[0] >> 4) & 0xF, early.words[3] >> 8, levels[0],
           levels[1], levels[2], levels[3]);
  check(tie_cycle == 256 * (int64_t)timeout - 7 && tie.done &&
            (tie.words[0] & 0xF) == 0 && (tie.words[3] >> 8) != 0 &&
            early_cycle == tie_cycle - 1 && early.done &&
            (early.words[0] & 0xF) == 0 && (early.words[3] >> 8) != 0 &&
            !levels[0] && levels[1] && levels[2] && !levels[3],
        name, detail);
}

/* Add count symbols of the code from sample start, symbol s with the sign
   signs[s] (all +1 for NULL) */
static void add_symbols(frame *f, const frame_cfg *c, double start, int count,
                        double amplitude, const int *signs) {
  int spread = c->s16 ? 16 : 4;
  int s;
  int j;
  for (s = 0; s < count; s++) {
    for (j = 0; j < c->length; j++) {
      if (!c->code[j]) continue;
      add_pulse(f, start + 2.0 * ((double)s * c->length + j) * spread,
                amplitude * (signs ? signs[s] : 1) * c->code[j], 0.0);
    }
  }
}

/* Run an attempt of L = 31, S = 4 on symbols of random sign from sample 3000
   and, when later is not zero, a preamble twice as strong from sample
   3000 + later, and return the push of the outcome */
static int64_t timeout_run(trn_ctx *ctx, int64_t later, unsigned timeout,
                           run_result *r) {
  frame_cfg c;
  frame f;
  int signs[40];
  int period = 248;
  int total = 3000 + 60 * period + 20000;
  int s;
  int n;

  default_frame(&c, 31, 0, 90u);
  c.noise = 1.0;
  f.count = total;
  f.x_i = (double *)calloc((size_t)total, sizeof(double));
  f.x_q = (double *)calloc((size_t)total, sizeof(double));
  for (s = 0; s < 40; s++) signs[s] = uniform() < 0.5 ? -1 : 1;
  add_symbols(&f, &c, 3000.0, 40, 6.0, signs);
  if (later) add_symbols(&f, &c, 3000.0 + (double)later, 40, 12.0, NULL);
  for (n = 0; n < total; n++) {
    f.x_i[n] += c.noise * normal();
    f.x_q[n] += c.noise * normal();
  }
  program(ctx, &c);
  trn_set_reg(ctx, 0x068, timeout);
  run_frame(ctx, &c, &f, 1000000, r, 16);
  free(f.x_i);
  free(f.x_q);
  return trn_trace(ctx, TRN_TRACE_SAMPLES) / 3 - 1;
}

/* Symbols of random sign give a strong candidate that fails. A timeout due
   while it is under test is deferred to the cycle after it leaves test, one
   cycle after its acq_detect cycle, which follows from its peak by the
   latency of N = 8. */
static void test_timeout_after_fail(void) {
  trn_ctx *free_run = trn_new();
  trn_ctx *ctx = trn_new();
  run_result r;
  char detail[400];
  int64_t found;
  int64_t target;
  int64_t leave;
  int64_t due;
  int64_t push;
  unsigned timeout;

  timeout_run(free_run, 0, 0, &r);
  found = trn_acq_candidate(free_run, 0, TRN_CAND_END_INDEX) / 3 + 32;
  target = trn_acq_candidate(free_run, 0, TRN_CAND_PEAK_INDEX) + 9 * 248;
  leave = target / 3 + 18 +
          trn_model_acq_detect_latency(8, (int)(target % 3)) + 1;
  timeout = (unsigned)((found + 2 + 7 + 255) / 256);
  due = 256 * (int64_t)timeout - 7;
  push = timeout_run(ctx, 0, timeout, &r);
  snprintf(detail, sizeof(detail),
           "candidate %s %s, cycles %lld to %lld (%lld), second found %lld, "
           "TIMEOUT %u due %lld, outcome %02x at push %lld",
           trn_acq_candidate(free_run, 0, TRN_CAND_STRONG) ? "strong" : "weak",
           trn_acq_candidate(free_run, 0, TRN_CAND_PASSED) ? "passed" : "failed",
           (long long)found,
           (long long)trn_acq_candidate(free_run, 0, TRN_CAND_LEAVE_CYCLE),
           (long long)leave,
           (long long)trn_acq_candidate(free_run, 1, TRN_CAND_FOUND_CYCLE),
           timeout, (long long)due, r.words[0] & 0xFF, (long long)push);
  check(trn_acq_candidate(free_run, 0, TRN_CAND_STRONG) &&
            !trn_acq_candidate(free_run, 0, TRN_CAND_PASSED) &&
            !trn_acq_candidate(free_run, 0, TRN_CAND_REPLACED) &&
            trn_acq_candidate(free_run, 0, TRN_CAND_LEAVE_CYCLE) == leave &&
            due > found + 1 && due <= leave && r.done &&
            (r.words[0] & 0xFF) == 0x11 && push == leave + 1,
        "acq_timeout_after_failed_test", detail);
  trn_free(free_run);
  trn_free(ctx);
}

/* A stronger preamble that starts half a pass off the symbols of random
   sign, six symbols later, replaces their candidate while it is under test
   and is the detection. A timeout due while the first candidate is under
   test ends the attempt in the cycle of acq_srch_restart of the second,
   one cycle after it is found. */
static void test_timeout_replaced(void) {
  trn_ctx *free_run = trn_new();
  trn_ctx *ctx = trn_new();
  run_result r;
  run_result free_result;
  char detail[400];
  int64_t later = 6 * 248 + 124;
  int64_t first;
  int64_t second;
  int64_t due;
  int64_t push;
  unsigned timeout;

  timeout_run(free_run, later, 0, &free_result);
  first = trn_acq_candidate(free_run, 0, TRN_CAND_END_INDEX) / 3 + 32;
  second = trn_acq_candidate(free_run, 1, TRN_CAND_END_INDEX) / 3 + 32;
  timeout = (unsigned)((first + 2 + 7 + 255) / 256);
  due = 256 * (int64_t)timeout - 7;
  push = timeout_run(ctx, later, timeout, &r);
  snprintf(detail, sizeof(detail),
           "candidates %lld, first replaced %lld found %lld leaves %lld, "
           "second found %lld passed %lld, free run %02x, TIMEOUT %u due %lld, "
           "outcome %02x at push %lld",
           (long long)trn_trace(free_run, TRN_TRACE_CANDIDATES),
           (long long)trn_acq_candidate(free_run, 0, TRN_CAND_REPLACED),
           (long long)first,
           (long long)trn_acq_candidate(free_run, 0, TRN_CAND_LEAVE_CYCLE),
           (long long)second,
           (long long)trn_acq_candidate(free_run, 1, TRN_CAND_PASSED),
           free_result.words[0] & 0xFF, timeout, (long long)due,
           r.words[0] & 0xFF, (long long)push);
  check(trn_trace(free_run, TRN_TRACE_CANDIDATES) == 2 &&
            trn_acq_candidate(free_run, 0, TRN_CAND_REPLACED) &&
            trn_acq_candidate(free_run, 0, TRN_CAND_LEAVE_CYCLE) == second &&
            trn_acq_candidate(free_run, 1, TRN_CAND_PASSED) &&
            trn_trace(free_run, TRN_TRACE_PEAK_INDEX) ==
                trn_acq_candidate(free_run, 1, TRN_CAND_PEAK_INDEX) &&
            due > first + 1 && due <= second && r.done &&
            (r.words[0] & 0xFF) == 0x11 && push == second + 1,
        "acq_timeout_at_replacement", detail);
  trn_free(free_run);
  trn_free(ctx);
}

/* Timing of a batch of frames */
static void test_speed(void) {
  frame_cfg c;
  frame f;
  run_result r;
  trn_ctx *ctx = trn_new();
  char detail[128];
  clock_t start;
  double seconds;
  int k;
  int ok = 1;
  default_frame(&c, 127, 0, 17u);
  c.symbols = 32;
  c.noise = 1.0;
  make_frame(&c, &f, 60000);
  program(ctx, &c);
  start = clock();
  for (k = 0; k < 200; k++) {
    run_frame(ctx, &c, &f, 0, &r, 16);
    if (!r.done || (r.words[0] & 0xF) != 0) ok = 0;
  }
  seconds = (double)(clock() - start) / CLOCKS_PER_SEC;
  snprintf(detail, sizeof(detail), "200 frames in %.2f s", seconds);
  check(ok && seconds < 20.0, "speed_200_frames", detail);
  free(f.x_i);
  free(f.x_q);
  trn_free(ctx);
}


/* SEC-DED masks match the published table, and errors decode */
static void test_secded(void) {
  static const uint64_t masks[6] = {0x55555556AAAD5Bull, 0x9999999B33366Dull,
                                    0xE1E1E1E3C3C78Eull, 0xFE01FE03FC07F0ull,
                                    0xFFFE0003FFF800ull, 0xFFFFFFFC000000ull};
  int ok = 1;
  int k;
  int bit;
  for (k = 0; k < 6; k++) {
    uint64_t code = trn_model_secded_encode(masks[k]);
    int j;
    uint64_t mask = 0;
    for (j = 0; j < 56; j++)
      if ((trn_model_secded_encode((uint64_t)1 << j) >> (56 + k)) & 1u)
        mask |= (uint64_t)1 << j;
    if (mask != masks[k]) ok = 0;
    (void)code;
  }
  for (bit = 0; bit < 64; bit++) {
    uint64_t data = 0x00A5C3F00F3C5A96ull;
    uint64_t word = trn_model_secded_encode(data);
    uint64_t out = 0;
    int result = trn_model_secded_decode(word ^ ((uint64_t)1 << bit), &out);
    if (out != data || result != (bit == 63 ? 0 : 1)) ok = 0;
    if (bit < 62 &&
        trn_model_secded_decode(word ^ ((uint64_t)3 << bit), &out) != 2)
      ok = 0;
  }
  check(ok, "secded_code", "");
}

/* The accumulator alone forms exact sums and applies a gain ratio */
static void test_pac_unit(int impulse_tap) {
  static const int pattern[8] = {0, 1, 0, -1, 1, 0, 0, -1};
  trn_ctx *ctx = trn_new();
  int period = 2 * 16 * 4;
  int64_t origin = 5 * period + 32;
  int ratio = 20626;
  int passes_before = 6;
  int preamble = 14;
  int64_t tag = origin + (int64_t)passes_before * period + 10;
  int64_t expect_i;
  int64_t n;
  int j;
  unsigned code = 0;
  char detail[256];
  int64_t got;
  int amplitude = 300;
  int scaled = (amplitude * ratio + 8192) >> 14;
  int committed_after;

  for (j = 0; j < 8; j++)
    code |= (pattern[j] > 0 ? 1u : (pattern[j] < 0 ? 3u : 0u)) << (2 * j);
  trn_set_reg(ctx, 0x014, 16u | (8u << 16));
  trn_set_reg(ctx, 0x018, code);
  trn_unit_pac_arm(ctx);
  trn_unit_pac_coh_start(ctx, origin, 1);
  trn_unit_pac_tag(ctx, tag, ratio);

  /* Drive passes of one impulse, scaled after the tag */
  for (n = period; n < origin + (int64_t)(preamble + 12) * period; n++) {
    int64_t pass = (n - origin) / period;
    int t = (int)((n - origin) % period);
    int value = 0;
    int sign = 1;
    if (n >= origin && pass < preamble + 8) {
      if (pass >= preamble) sign = pattern[pass - preamble];
      if (t == impulse_tap) value = sign * (n >= tag ? scaled : amplitude);
    }
    trn_unit_pac_output(ctx, n, value, 0, 0, (uint64_t)n * 64u);
    if (trn_unit_pac_query(ctx, TRN_UNIT_DONE) || trn_unit_pac_query(ctx, TRN_UNIT_ERROR))
      break;
  }

  /* Passes 6 and 7 are erased, later ones add the scaled impulse */
  committed_after = preamble - passes_before - 2 + 2;
  expect_i = (((int64_t)passes_before * amplitude) * ratio + 8192) >> 14;
  expect_i += (int64_t)committed_after * scaled;
  got = trn_unit_pac_tap(ctx, impulse_tap, 0);
  snprintf(detail, sizeof(detail),
           "tap=%d done=%lld error=%lld symbols=%lld peak=%lld value=%lld "
           "expect=%lld sfd_index=%lld",
           impulse_tap, (long long)trn_unit_pac_query(ctx, TRN_UNIT_DONE),
           (long long)trn_unit_pac_query(ctx, TRN_UNIT_ERROR),
           (long long)trn_unit_pac_query(ctx, TRN_UNIT_SYMBOLS),
           (long long)trn_unit_pac_query(ctx, TRN_UNIT_PEAK_TAP),
           (long long)got, (long long)expect_i,
           (long long)trn_unit_pac_query(ctx, TRN_UNIT_SFD_INDEX));
  check(trn_unit_pac_query(ctx, TRN_UNIT_DONE) == 1 && got == expect_i &&
            trn_unit_pac_query(ctx, TRN_UNIT_PEAK_TAP) == impulse_tap &&
            trn_unit_pac_query(ctx, TRN_UNIT_SFD_INDEX) ==
                origin + (int64_t)(preamble + 7) * period,
        "pac_unit_exact_sums", detail);
  trn_free(ctx);
}

/* The metric stays on tap P/4 until four symbols are committed. Passes 1
   to 5 hold nothing at the metric taps, so they score r = 0, and the
   attempt runs on with one symbol. */
static void test_pac_peak_hold(void) {
  trn_ctx *ctx = trn_new();
  int period = 2 * 16 * 4;
  int64_t origin = 5 * period + 32;
  int passes = 6;
  int64_t n;
  char detail[256];
  int64_t symbols;
  int64_t peak;
  int64_t tracks;
  int64_t armed_peak;

  trn_set_reg(ctx, 0x014, 16u | (8u << 16));
  trn_unit_pac_arm(ctx);
  armed_peak = trn_unit_pac_query(ctx, TRN_UNIT_PEAK_TAP);
  trn_unit_pac_coh_start(ctx, origin, 1);

  /* Drive an impulse at tap 40, outside the metric taps of P/4 */
  for (n = period; n < origin + (int64_t)passes * period; n++) {
    int t = (int)((n - origin) % period);
    int value = (n >= origin && t == 40) ? 300 : 0;
    trn_unit_pac_output(ctx, n, value, 0, 0, (uint64_t)n * 64u);
  }
  symbols = trn_unit_pac_query(ctx, TRN_UNIT_SYMBOLS);
  peak = trn_unit_pac_query(ctx, TRN_UNIT_PEAK_TAP);
  tracks = trn_unit_pac_query(ctx, TRN_UNIT_TRACK_COUNT);
  snprintf(detail, sizeof(detail),
           "passes=%lld symbols=%lld armed_peak=%lld peak=%lld tracks=%lld "
           "freeze=%lld",
           (long long)trn_unit_pac_query(ctx, TRN_UNIT_PASSES),
           (long long)symbols, (long long)armed_peak, (long long)peak,
           (long long)tracks,
           (long long)trn_unit_pac_query(ctx, TRN_UNIT_FREEZE_INDEX));
  check(trn_unit_pac_query(ctx, TRN_UNIT_PASSES) == passes &&
            trn_unit_pac_query(ctx, TRN_UNIT_ERROR) == 0 && symbols == 1 &&
            armed_peak == period / 4 && peak == period / 4 && tracks == 0 &&
            trn_unit_pac_query(ctx, TRN_UNIT_FREEZE_INDEX) ==
                origin + 2 * (int64_t)period + 384,
        "pac_unit_peak_hold", detail);
  trn_free(ctx);
}

/* Outcome of a run on impulses at P/4 */
typedef struct {
  int64_t error;
  int64_t passes;
  int64_t symbols;
  int64_t done;
  int64_t sfd_index;
} preamble_result;

#define PREAMBLE_FRAME (16u | (8u << 16))
#define PREAMBLE_ORIGIN (5 * 128 + 32)

/* Drive coherent passes of P = 128 with an impulse at the metric tap P/4.
   Pass j holds sign[j] * 300, scaled by the tag ratio from a tag at
   tag_index on (none when tag_index is negative), and the run stops at the
   first error or after the passes given. */
static void preamble_check_run(const int *sign, int passes, int64_t tag_index,
                               int strong, uint32_t frame, uint32_t pattern,
                               preamble_result *result) {
  trn_ctx *ctx = trn_new();
  int period = 128;
  int64_t origin = PREAMBLE_ORIGIN;
  int ratio = 20626;
  int scaled = (300 * ratio + 8192) >> 14;
  int64_t n;

  trn_set_reg(ctx, 0x014, frame);
  trn_set_reg(ctx, 0x018, pattern);
  trn_unit_pac_arm(ctx);
  trn_unit_pac_coh_start(ctx, origin, strong);
  if (tag_index >= 0) trn_unit_pac_tag(ctx, tag_index, ratio);
  for (n = period; n < origin + (int64_t)passes * period; n++) {
    int64_t pass = n < origin ? -1 : (n - origin) / period;
    int t = (int)((n - origin) % period);
    int value = 0;
    if (pass >= 0 && t == period / 4)
      value = sign[pass] * (tag_index >= 0 && n >= tag_index ? scaled : 300);
    trn_unit_pac_output(ctx, n, value, 0, 0, (uint64_t)n * 64u);
    if (trn_unit_pac_query(ctx, TRN_UNIT_ERROR)) break;
  }
  result->error = trn_unit_pac_query(ctx, TRN_UNIT_ERROR);
  result->passes = trn_unit_pac_query(ctx, TRN_UNIT_PASSES);
  result->symbols = trn_unit_pac_query(ctx, TRN_UNIT_SYMBOLS);
  result->done = trn_unit_pac_query(ctx, TRN_UNIT_DONE);
  result->sfd_index = -1;
  if (trn_unit_pac_query(ctx, TRN_UNIT_SFD))
    result->sfd_index = trn_unit_pac_query(ctx, TRN_UNIT_SFD_INDEX);
  trn_free(ctx);
}

#define PATTERN_EIGHT 0xC1C4u

/* The pattern 0, +1, 0, -1, +1, 0, 0, -1 has its first value that is not
   +1 at position 0, so the negative rule looks A = 7 passes back. Passes of
   sign +1 or -1 always mismatch its four empty values, so only windows that
   hold passes of sign 0 can declare. */
static void test_preamble_negative(void) {
  static const int negative[16] = {1, 1, 1, -1, 1, 1, 1, 1,
                                   1, 1, 1, 1, 1, 1, 1, 1};
  static const int declare[16] = {1, 1, 1, -1, 1, 0, -1, 1,
                                  0, 0, -1, 0, 0, 0, 0, 0};
  static const int late_negative[16] = {1, 1, 1, 1, 1, -1, 1, 1,
                                        1, 1, 1, 1, 1, 1, 1, 1};
  static const int early_negative[20] = {1, 1, -1, 1, 1, 1, 1, 1, 1, 1,
                                         1, 1, 1, 1, 1, 1, 1, 1, 1, 1};
  preamble_result r[7];
  char detail[800];

  /* End a strong detection at pass 10, and let a weak one run on */
  preamble_check_run(negative, 14, -1, 1, PREAMBLE_FRAME, PATTERN_EIGHT,
                     &r[0]);
  preamble_check_run(negative, 14, -1, 0, PREAMBLE_FRAME, PATTERN_EIGHT,
                     &r[1]);

  /* Declare at pass 10, where the -1 of pass 3 meets the first 0 */
  preamble_check_run(declare, 16, -1, 1, PREAMBLE_FRAME, PATTERN_EIGHT, &r[2]);

  /* Erase passes 3 and 4 with a tag inside pass 3 */
  preamble_check_run(negative, 14, PREAMBLE_ORIGIN + 3 * 128 + 10, 1,
                     PREAMBLE_FRAME, PATTERN_EIGHT, &r[3]);

  /* Look back no pass for a pattern of all +1 */
  preamble_check_run(late_negative, 8, -1, 1, PREAMBLE_FRAME, 0x5555u, &r[4]);

  /* Look back 7 passes for 0, +1, 0, +1, +1, 0, 0, +1 */
  preamble_check_run(late_negative, 16, -1, 1, PREAMBLE_FRAME, 0x4144u, &r[5]);

  /* Look back 15 passes for a 16-symbol SFD that starts with 0 */
  preamble_check_run(early_negative, 20, -1, 1, PREAMBLE_FRAME | (1u << 9),
                     0x40000004u, &r[6]);

  snprintf(detail, sizeof(detail),
           "strong: error %lld pass %lld N %lld; weak: error %lld pass %lld "
           "N %lld; declared: error %lld done %lld sfd %lld N %lld; erased: "
           "error %lld pass %lld N %lld; all +1: error %lld pass %lld N %lld; "
           "no -1: error %lld pass %lld N %lld; sfd16: error %lld pass %lld "
           "N %lld",
           (long long)r[0].error, (long long)r[0].passes, (long long)r[0].symbols,
           (long long)r[1].error, (long long)r[1].passes, (long long)r[1].symbols,
           (long long)r[2].error, (long long)r[2].done,
           (long long)r[2].sfd_index, (long long)r[2].symbols,
           (long long)r[3].error, (long long)r[3].passes, (long long)r[3].symbols,
           (long long)r[4].error, (long long)r[4].passes, (long long)r[4].symbols,
           (long long)r[5].error, (long long)r[5].passes, (long long)r[5].symbols,
           (long long)r[6].error, (long long)r[6].passes, (long long)r[6].symbols);
  check(r[0].error == 2 && r[0].passes == 10 && r[0].symbols == 10 &&
            r[1].error == 0 && r[1].passes == 14 && r[1].symbols == 13 &&
            r[2].error == 0 && r[2].done == 1 &&
            r[2].sfd_index == PREAMBLE_ORIGIN + 10 * 128 &&
            r[2].symbols == 5 &&
            r[3].error == 0 && r[3].passes == 14 && r[3].symbols == 12 &&
            r[4].error == 2 && r[4].passes == 5 && r[4].symbols == 5 &&
            r[5].error == 2 && r[5].passes == 12 && r[5].symbols == 12 &&
            r[6].error == 2 && r[6].passes == 17 && r[6].symbols == 17,
        "pac_preamble_negative", detail);
}

/* Passes of sign 0 score r = 0 and neither commit nor end the attempt, and
   PATTERN_EIGHT never correlates above 512 on passes of +1 and 0. With
   passes 1 and 2 erased by a gain tag, counted pass 16 is pass 17. */
static void test_preamble_commits(void) {
  static const int seven[24] = {1, 0, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1,
                                0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  static const int eight[24] = {1, 0, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1,
                                0, 1, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0};
  static const int declare[20] = {1, 0, 0, 0, 0, 0, 0, 0, 0, 1,
                                  0, -1, 1, 0, 0, -1, 0, 0, 0, 0};
  int64_t tag = PREAMBLE_ORIGIN + 128 + 10;
  int third[34];
  preamble_result r[5];
  char detail[600];
  int j;

  /* Commit every third pass after two, 12 symbols by pass 31 */
  for (j = 0; j < 34; j++) third[j] = j < 2 || j % 3 == 1 ? 1 : 0;

  /* Seven symbols at pass 17 end the attempt, and eight, the last committed
     by pass 17 itself, let it run on */
  preamble_check_run(seven, 24, tag, 1, PREAMBLE_FRAME, PATTERN_EIGHT, &r[0]);
  preamble_check_run(eight, 24, tag, 1, PREAMBLE_FRAME, PATTERN_EIGHT, &r[1]);

  /* Check no weak detection */
  preamble_check_run(seven, 24, tag, 0, PREAMBLE_FRAME, PATTERN_EIGHT, &r[2]);

  /* Move the check to pass 31 for a 16-symbol SFD */
  preamble_check_run(third, 34, -1, 1, PREAMBLE_FRAME | (1u << 9),
                     PATTERN_EIGHT, &r[3]);

  /* Declare at pass 15 on three symbols */
  preamble_check_run(declare, 20, -1, 1, PREAMBLE_FRAME, PATTERN_EIGHT, &r[4]);

  snprintf(detail, sizeof(detail),
           "seven: error %lld pass %lld N %lld; eight: error %lld pass %lld "
           "N %lld; weak: error %lld pass %lld N %lld; sfd16: error %lld "
           "pass %lld N %lld; declared: error %lld done %lld sfd %lld N %lld",
           (long long)r[0].error, (long long)r[0].passes, (long long)r[0].symbols,
           (long long)r[1].error, (long long)r[1].passes, (long long)r[1].symbols,
           (long long)r[2].error, (long long)r[2].passes, (long long)r[2].symbols,
           (long long)r[3].error, (long long)r[3].passes, (long long)r[3].symbols,
           (long long)r[4].error, (long long)r[4].done,
           (long long)r[4].sfd_index, (long long)r[4].symbols);
  check(r[0].error == 2 && r[0].passes == 17 && r[0].symbols == 7 &&
            r[1].error == 0 && r[1].passes == 24 && r[1].symbols == 8 &&
            r[2].error == 0 && r[2].passes == 24 && r[2].symbols == 7 &&
            r[3].error == 2 && r[3].passes == 31 && r[3].symbols == 12 &&
            r[4].error == 0 && r[4].done == 1 &&
            r[4].sfd_index == PREAMBLE_ORIGIN + 15 * 128 && r[4].symbols == 3,
        "pac_preamble_commits", detail);
}

/* Parse a hex string of 16 bytes */
static void hex16(const char *text, uint8_t *bytes) {
  int k;
  for (k = 0; k < 16; k++) {
    unsigned value = 0;
    sscanf(text + 2 * k, "%2x", &value);
    bytes[k] = (uint8_t)value;
  }
}

/* AES-128 against the FIPS-197 known answers */
static void test_aes_fips197(void) {
  uint8_t key[16];
  uint8_t in[16];
  uint8_t out[16];
  uint8_t expect[16];
  uint8_t round_keys[176];
  char detail[160];
  int ok = 1;

  /* S-box entries of FIPS-197 Section 5.1.1 and Figure 7 */
  if (trn_model_aes_sbox(0x53) != 0xED || trn_model_aes_sbox(0x00) != 0x63 ||
      trn_model_aes_sbox(0xFF) != 0x16)
    ok = 0;

  /* Key expansion of FIPS-197 Appendix A.1, words w[4] and w[43] */
  hex16("2b7e151628aed2a6abf7158809cf4f3c", key);
  trn_model_aes128_expand(key, round_keys);
  if (memcmp(round_keys + 16, "\xa0\xfa\xfe\x17", 4) != 0 ||
      memcmp(round_keys + 172, "\xb6\x63\x0c\xa6", 4) != 0)
    ok = 0;

  /* Cipher example of FIPS-197 Appendix B */
  hex16("3243f6a8885a308d313198a2e0370734", in);
  hex16("3925841d02dc09fbdc118597196a0b32", expect);
  trn_model_aes128(key, in, out);
  if (memcmp(out, expect, 16) != 0) ok = 0;

  /* AES-128 example of FIPS-197 Appendix C.1 */
  hex16("000102030405060708090a0b0c0d0e0f", key);
  hex16("00112233445566778899aabbccddeeff", in);
  hex16("69c4e0d86a7b0430d8cdb78070b4c55a", expect);
  trn_model_aes128(key, in, out);
  snprintf(detail, sizeof(detail), "C.1 output %02x%02x..%02x%02x", out[0],
           out[1], out[14], out[15]);
  if (memcmp(out, expect, 16) != 0) ok = 0;
  check(ok, "aes_fips197", detail);
}

/* Counter mode against NIST SP 800-38A Appendix F.5.1, and the wrap */
static void test_sts_counter_mode(void) {
  static const char *blocks[4] = {"ec8cdf7398607cb0f2d21675ea9ea1e4",
                                  "362b7c3c6773516318a077d7fc5073ae",
                                  "6a2cc3787889374fbeb4c81b17ba6c44",
                                  "e89c399ff0f198c6d40a31db156cabfe"};
  uint8_t key[16];
  uint8_t counter[16];
  uint8_t next[16];
  int8_t polarity[512];
  int ok = 1;
  int b;
  int i;

  hex16("2b7e151628aed2a6abf7158809cf4f3c", key);
  hex16("f0f1f2f3f4f5f6f7f8f9fafbfcfdfeff", counter);
  trn_model_sts_polarities(key, counter, 4, polarity);
  for (b = 0; b < 4; b++) {
    uint8_t expect[16];
    hex16(blocks[b], expect);
    for (i = 0; i < 128; i++) {
      int bit = (expect[i / 8] >> (7 - i % 8)) & 1;
      if (polarity[128 * b + i] != (bit ? 1 : -1)) ok = 0;
    }
  }

  /* Counter FF..FF plus one wraps to zero */
  memset(counter, 0xFF, 16);
  trn_model_sts_counter(counter, 1, next);
  for (i = 0; i < 16; i++)
    if (next[i] != 0) ok = 0;
  trn_model_sts_counter(counter, 32, next);
  for (i = 0; i < 15; i++)
    if (next[i] != 0) ok = 0;
  if (next[15] != 31) ok = 0;
  check(ok, "sts_counter_mode", "");
}

/* Run every test, or only the numbers given */
/* A level drop of 16 dB with a 6 dB gain step, worked from the accumulator
   specification: two erased passes, one level pass, one wait pass */
static void test_pac_level(void) {
  static const int pattern[8] = {0, 1, 0, -1, 1, 0, 0, -1};
  trn_ctx *ctx = trn_new();
  int period = 2 * 16 * 4;
  int tap = 33;
  int64_t origin = 5 * period + 32;
  int ratio = 8211;
  int before = 300;
  int after = 48;
  int passes_before = 6;
  int preamble = 14;
  int64_t tag = origin + (int64_t)passes_before * period + 10;
  int64_t committed = (int64_t)passes_before * before;
  int64_t scaled;
  int64_t r;
  int64_t level;
  int64_t scale;
  int64_t expect;
  int64_t n;
  int later;
  int j;
  unsigned code = 0;
  char detail[256];

  for (j = 0; j < 8; j++)
    code |= (pattern[j] > 0 ? 1u : (pattern[j] < 0 ? 3u : 0u)) << (2 * j);
  trn_set_reg(ctx, 0x014, 16u | (8u << 16));
  trn_set_reg(ctx, 0x018, code);
  trn_unit_pac_arm(ctx);
  trn_unit_pac_coh_start(ctx, origin, 1);
  trn_unit_pac_tag(ctx, tag, ratio);
  for (n = period; n < origin + (int64_t)(preamble + 12) * period; n++) {
    int64_t pass = (n - origin) / period;
    int t = (int)((n - origin) % period);
    int value = 0;
    int sign = 1;
    if (n >= origin && pass < preamble + 8) {
      if (pass >= preamble) sign = pattern[pass - preamble];
      if (t == tap) value = sign * (n >= tag ? after : before);
    }
    trn_unit_pac_output(ctx, n, value, 0, 0, (uint64_t)n * 64u);
    if (trn_unit_pac_query(ctx, TRN_UNIT_DONE) || trn_unit_pac_query(ctx, TRN_UNIT_ERROR))
      break;
  }

  /* Level pass 8 reads the reference at the tag ratio alone */
  scaled = (committed * ratio + 8192) >> 14;
  r = 256 * (int64_t)after * passes_before / scaled;
  level = 64 * (r < 16 ? 16 : (r > 512 ? 512 : r));

  /* Wait pass 9 folds the level ratio, pass 10 commits with both */
  scale = (ratio * level + 8192) >> 14;
  later = (preamble - passes_before - 4) + 2;
  expect = ((committed * scale + 8192) >> 14) + (int64_t)later * after;
  snprintf(detail, sizeof(detail),
           "r=%lld level=%lld scale=%lld value=%d expect=%lld symbols=%lld "
           "sfd_index=%lld",
           (long long)r, (long long)level, (long long)scale,
           trn_unit_pac_tap(ctx, tap, 0), (long long)expect,
           (long long)trn_unit_pac_query(ctx, TRN_UNIT_SYMBOLS),
           (long long)trn_unit_pac_query(ctx, TRN_UNIT_SFD_INDEX));
  check(trn_unit_pac_query(ctx, TRN_UNIT_DONE) == 1 &&
            trn_unit_pac_tap(ctx, tap, 0) == expect &&
            trn_unit_pac_query(ctx, TRN_UNIT_SYMBOLS) ==
                passes_before + later &&
            trn_unit_pac_query(ctx, TRN_UNIT_SFD_INDEX) ==
                origin + (int64_t)(preamble + 7) * period,
        "pac_unit_level_drop", detail);
  trn_free(ctx);
}

/* A level drop of 10 dB with no gain step: three passes in band, then a
   level pass and a wait pass, worked from the accumulator specification */
static void test_pac_level_no_tag(void) {
  static const int pattern[8] = {0, 1, 0, -1, 1, 0, 0, -1};
  trn_ctx *ctx = trn_new();
  int period = 2 * 16 * 4;
  int tap = 33;
  int64_t origin = 5 * period + 32;
  int before = 300;
  int after = 95;
  int passes_before = 6;
  int preamble = 14;
  int64_t drop = origin + (int64_t)passes_before * period;
  int64_t committed = (int64_t)passes_before * before;
  int64_t r;
  int64_t level;
  int64_t scale;
  int64_t expect;
  int64_t n;
  int later;
  int j;
  unsigned code = 0;
  char detail[256];

  for (j = 0; j < 8; j++)
    code |= (pattern[j] > 0 ? 1u : (pattern[j] < 0 ? 3u : 0u)) << (2 * j);
  trn_set_reg(ctx, 0x014, 16u | (8u << 16));
  trn_set_reg(ctx, 0x018, code);
  trn_unit_pac_arm(ctx);
  trn_unit_pac_coh_start(ctx, origin, 1);
  for (n = period; n < origin + (int64_t)(preamble + 12) * period; n++) {
    int64_t pass = (n - origin) / period;
    int t = (int)((n - origin) % period);
    int value = 0;
    int sign = 1;
    if (n >= origin && pass < preamble + 8) {
      if (pass >= preamble) sign = pattern[pass - preamble];
      if (t == tap) value = sign * (n >= drop ? after : before);
    }
    trn_unit_pac_output(ctx, n, value, 0, 0, (uint64_t)n * 64u);
    if (trn_unit_pac_query(ctx, TRN_UNIT_DONE) || trn_unit_pac_query(ctx, TRN_UNIT_ERROR))
      break;
  }

  /* Passes 6 to 8 are in band, 9 sets the flag, 10 measures the level */
  r = 256 * (int64_t)after * passes_before / committed;
  level = 64 * (r < 16 ? 16 : (r > 512 ? 512 : r));

  /* Wait pass 11 folds the level ratio, pass 12 commits with it */
  scale = level;
  later = (preamble - passes_before - 6) + 2;
  expect = ((committed * scale + 8192) >> 14) + (int64_t)later * after;
  snprintf(detail, sizeof(detail),
           "r=%lld level=%lld value=%d expect=%lld symbols=%lld",
           (long long)r, (long long)level, trn_unit_pac_tap(ctx, tap, 0),
           (long long)expect,
           (long long)trn_unit_pac_query(ctx, TRN_UNIT_SYMBOLS));
  check(trn_unit_pac_query(ctx, TRN_UNIT_DONE) == 1 &&
            trn_unit_pac_tap(ctx, tap, 0) == expect &&
            trn_unit_pac_query(ctx, TRN_UNIT_SYMBOLS) ==
                passes_before + later,
        "pac_unit_level_no_tag", detail);
  trn_free(ctx);
}

/* A 10 dB drop with no gain step at the second-last preamble symbol, before
   the SFD 0, 0, +1, -1, +1, -1, -1, +1: the empty SFD symbols are faint and
   keep the count in band, so the fifth SFD symbol is the level pass */
static void test_pac_level_faint(void) {
  static const int pattern[8] = {0, 0, 1, -1, 1, -1, -1, 1};
  trn_ctx *ctx = trn_new();
  int period = 2 * 16 * 4;
  int tap = 33;
  int64_t origin = 5 * period + 32;
  int before = 300;
  int after = 95;
  int preamble = 14;
  int64_t drop = origin + (int64_t)(preamble - 2) * period;
  int64_t committed = (int64_t)(preamble - 2) * before;
  int64_t r;
  int64_t level;
  int64_t scaled;
  int64_t expect;
  int64_t n;
  int j;
  unsigned code = 0;
  char detail[256];

  for (j = 0; j < 8; j++)
    code |= (pattern[j] > 0 ? 1u : (pattern[j] < 0 ? 3u : 0u)) << (2 * j);
  trn_set_reg(ctx, 0x014, 16u | (8u << 16));
  trn_set_reg(ctx, 0x018, code);
  trn_unit_pac_arm(ctx);
  trn_unit_pac_coh_start(ctx, origin, 1);
  for (n = period; n < origin + (int64_t)(preamble + 12) * period; n++) {
    int64_t pass = (n - origin) / period;
    int t = (int)((n - origin) % period);
    int value = 0;
    int sign = 1;
    if (n >= origin && pass < preamble + 8) {
      if (pass >= preamble) sign = pattern[pass - preamble];
      if (t == tap) value = sign * (n >= drop ? after : before);
    }
    trn_unit_pac_output(ctx, n, value, 0, 0, (uint64_t)n * 64u);
    if (trn_unit_pac_query(ctx, TRN_UNIT_DONE) || trn_unit_pac_query(ctx, TRN_UNIT_ERROR))
      break;
  }

  /* Passes 12, 13, 16 and 17 are in band, 14 and 15 faint, 18 the level
     pass, 19 the wait pass, 20 reads the scaled reference and 21 commits
     with C = 81 + 81 + 4*256 = 1,186 and two mismatches */
  r = 256 * (int64_t)after * (preamble - 2) / committed;
  level = 64 * (r < 16 ? 16 : (r > 512 ? 512 : r));
  scaled = (committed * level + 8192) >> 14;
  expect = scaled + after;
  snprintf(detail, sizeof(detail),
           "r=%lld level=%lld value=%d expect=%lld symbols=%lld sfd_index=%lld "
           "error=%lld",
           (long long)r, (long long)level, trn_unit_pac_tap(ctx, tap, 0),
           (long long)expect,
           (long long)trn_unit_pac_query(ctx, TRN_UNIT_SYMBOLS),
           (long long)trn_unit_pac_query(ctx, TRN_UNIT_SFD_INDEX),
           (long long)trn_unit_pac_query(ctx, TRN_UNIT_ERROR));
  check(r == 81 && expect == 1234 &&
            trn_unit_pac_query(ctx, TRN_UNIT_DONE) == 1 &&
            trn_unit_pac_tap(ctx, tap, 0) == expect &&
            trn_unit_pac_query(ctx, TRN_UNIT_SYMBOLS) == preamble - 1 &&
            trn_unit_pac_query(ctx, TRN_UNIT_SFD_INDEX) ==
                origin + (int64_t)(preamble + 7) * period,
        "pac_unit_level_faint", detail);
  trn_free(ctx);
}

/* One attempt of the accumulator alone with an impulse of 300 at tap 33 over
   14 preamble symbols and the SFD 0, +1, 0, -1, +1, 0, 0, -1, then y1 and y2
   in the two passes after it. Returns the error code, or 0 when done */
static int pac_false_sfd_run(int first, int second, int tag_first,
                             int early_slip, int first_tap, int second_tap) {
  static const int pattern[8] = {0, 1, 0, -1, 1, 0, 0, -1};
  trn_ctx *ctx = trn_new();
  int period = 128;
  int64_t origin = 5 * period + 32;
  int preamble = 14;
  int64_t n;
  int outcome;
  int j;
  unsigned code = 0;

  for (j = 0; j < 8; j++)
    code |= (pattern[j] > 0 ? 1u : (pattern[j] < 0 ? 3u : 0u)) << (2 * j);
  trn_set_reg(ctx, 0x014, 16u | (8u << 16));
  trn_set_reg(ctx, 0x018, code);
  trn_unit_pac_arm(ctx);
  trn_unit_pac_coh_start(ctx, origin, 1);
  if (tag_first) trn_unit_pac_tag(ctx, origin + (int64_t)(preamble + 8) * period, 16384);
  if (early_slip) trn_unit_pac_slip(ctx, origin + (int64_t)(preamble + 7) * period + 10, 0);
  for (n = period; n < origin + (int64_t)(preamble + 14) * period; n++) {
    int64_t pass = (n - origin) / period;
    int t = (int)((n - origin) % period);
    int value = 0;
    if (n >= origin && pass < preamble + 8 && t == 33)
      value = pass < preamble ? 300 : 300 * pattern[pass - preamble];
    else if (n >= origin && pass == preamble + 8 && t == first_tap)
      value = first;
    else if (n >= origin && pass == preamble + 9 && t == second_tap)
      value = second;
    trn_unit_pac_output(ctx, n, value, 0, 0, (uint64_t)n * 64u);
    if (trn_unit_pac_query(ctx, TRN_UNIT_DONE) || trn_unit_pac_query(ctx, TRN_UNIT_ERROR))
      break;
  }
  outcome = trn_unit_pac_query(ctx, TRN_UNIT_DONE)
                ? (trn_unit_pac_tap(ctx, 33, 0) == 16 * 300 &&
                           trn_unit_pac_query(ctx, TRN_UNIT_SLIPS) == 0
                       ? 0
                       : -1)
                : (int)trn_unit_pac_query(ctx, TRN_UNIT_ERROR);
  if (trn_unit_pac_query(ctx, TRN_UNIT_SFD_INDEX) != origin + (int64_t)(preamble + 7) * period)
    outcome = -2;
  trn_free(ctx);
  return outcome;
}

/* The SFD is declared at pass 21 with 16 symbols committed, so a test pass
   scores r = floor(256 * y / 300). FALSE is 128, and the SFD is false when
   the passes that are not erased sum to more than 128 each. An early slip in
   the SFD pass makes both test passes read tap t + 1 for tap t, so their
   metric sees tap 32 of the input, and it is dropped before the final CIR */
static void test_pac_false_sfd_sum(void) {
  static const struct {
    int first;
    int second;
    int tag;
    int slip;
    int first_tap;
    int second_tap;
    int expect;
  } cases[] = {
      {200, 0, 0, 0, 33, 33, 0},    /* 170 + 0 */
      {120, 181, 0, 0, 33, 33, 0},  /* 102 + 154 = 256 */
      {120, 182, 0, 0, 33, 33, 3},  /* 102 + 155 = 257, false SFD */
      {300, 120, 1, 0, 33, 33, 0},  /* first erased, 102 */
      {300, 160, 1, 0, 33, 33, 3},  /* first erased, 136, false SFD */
      {200, 200, 0, 1, 32, 32, 3},  /* slip held, 170 + 170 */
      {200, 200, 0, 1, 32, 33, 0},  /* slip held, 170 + 0 */
  };
  char detail[96] = "";
  int failures = 0;
  int k;
  for (k = 0; k < (int)(sizeof(cases) / sizeof(cases[0])); k++) {
    int got = pac_false_sfd_run(cases[k].first, cases[k].second, cases[k].tag,
                                cases[k].slip, cases[k].first_tap,
                                cases[k].second_tap);
    if (got != cases[k].expect) {
      if (!failures)
        snprintf(detail, sizeof(detail), "case %d: outcome %d, expected %d", k, got,
                 cases[k].expect);
      failures++;
    }
  }
  check(failures == 0, "pac_unit_false_sfd_sum", detail);
}

static int report_freq(const run_result *r) {
  return (int)((int32_t)r->words[3] >> 8);
}

/* The lagged estimate of a noise-free frame is within 8 of the true word,
   because the single product of N = 2 carries the ADC rounding of six outputs */
static void test_cfo_lags(int symbols, double turns_per_symbol) {
  frame_cfg c;
  run_result r;
  trn_ctx *probe = trn_new();
  uint32_t acq_cfg = (trn_get_reg(probe, 0x060) & ~0xF0000u) |
                     ((uint32_t)symbols << 16);
  double expect;
  char name[64];
  char detail[160];
  trn_free(probe);
  default_frame(&c, 127, 0, 31u);
  c.cfo = turns_per_symbol / (2.0 * 127 * 4);
  run_case(&c, 20000, 0x060, acq_cfg, &r, NULL);
  expect = c.cfo * 16777216.0;
  snprintf(name, sizeof(name), "cfo_lags_n%d_%gturn", symbols, turns_per_symbol);
  snprintf(detail, sizeof(detail), "code=%u freq=%d expect=%.1f", r.words[0] & 0xF,
           report_freq(&r), expect);
  check(r.done && (r.words[0] & 0xF) == 0 && fabs(report_freq(&r) - expect) <= 8.0,
        name, detail);
}

/* Pulse filter and lag unwrap of the carrier estimate, worked by hand for
   P = 1016 (RECIP 16513) */
static void test_cfo_products(void) {
  int32_t w_i[17] = {0};
  int32_t w_q[17] = {0};
  int64_t two;
  int64_t three;
  int floors;
  char detail[160];

  /* Floor of (a + 2b + c) / 4 */
  floors = trn_model_acq_pulse(-1, -1, 0) == -1 &&
           trn_model_acq_pulse(1, 1, 0) == 0 &&
           trn_model_acq_pulse(-3, -2, -1) == -2;

  /* N = 2: w[2] = (40, 100, 40) / 4 = 70 and w[3] = (100, 100j, 0) / 4 =
     25 + 50j, so Z[1] = 1750 + 3500j, theta[1] = 11548 and
     f = (11548 * 16513) >> 16 = 2909 */
  w_i[2] = trn_model_acq_pulse(40, 100, 40);
  w_q[2] = trn_model_acq_pulse(0, 0, 0);
  w_i[3] = trn_model_acq_pulse(100, 0, 0);
  w_q[3] = trn_model_acq_pulse(0, 100, 0);
  two = trn_model_acq_lag_freq(w_i, w_q, 2, 16513);

  /* N = 3 at 0.4 turn per symbol: theta[1] = 26214 and theta[2] = -13108,
     so e = 65536, m = 1, u[2] = 52428 and f = (52428 * 16513) >> 17 = 6605 */
  w_i[2] = 1000;
  w_q[2] = 0;
  w_i[3] = -809;
  w_q[3] = 588;
  w_i[4] = 309;
  w_q[4] = -951;
  three = trn_model_acq_lag_freq(w_i, w_q, 3, 16513);

  snprintf(detail, sizeof(detail), "floors=%d w3=%d%+dj N2=%lld N3=%lld",
           floors, trn_model_acq_pulse(100, 0, 0),
           trn_model_acq_pulse(0, 100, 0), (long long)two, (long long)three);
  check(floors && two == 2909 && three == 6605, "cfo_products", detail);
}

/* The capture sample of the front end follows the slips from m - 2048 on:
   a late slip at X <= x moves it later, an early slip at X < x earlier */
static void test_mid_sample(void) {
  static const struct {
    int count;
    int64_t index[2];
    int late[2];
    int64_t expect;
  } cases[] = {
      {0, {0, 0}, {0, 0}, 10000},          {1, {9000, 0}, {1, 0}, 10001},
      {1, {10000, 0}, {1, 0}, 10001},      {1, {10001, 0}, {1, 0}, 10000},
      {1, {9999, 0}, {0, 0}, 9999},        {1, {10000, 0}, {0, 0}, 10000},
      {1, {7951, 0}, {1, 0}, 10000},       {1, {7952, 0}, {1, 0}, 10001},
      {2, {10000, 10001}, {1, 0}, 10001},  {2, {9990, 9999}, {0, 1}, 10000},
  };
  int failures = 0;
  int k;
  char detail[96] = "";
  for (k = 0; k < (int)(sizeof(cases) / sizeof(cases[0])); k++) {
    int64_t x = trn_model_mid_sample(10000, cases[k].index, cases[k].late,
                                     cases[k].count);
    if (x != cases[k].expect) {
      if (!failures)
        snprintf(detail, sizeof(detail), "case %d: %lld, expected %lld", k,
                 (long long)x, (long long)cases[k].expect);
      failures++;
    }
  }
  check(failures == 0, "mid_sample", detail);
}

/* The request names the sample 2,048 after the first sample at or past
   8*K - 2048, also when an early slip there skips a position. With s = 1000,
   q = 32, d = 0 and S = 4 the reference is R = 2064 and 8*K - 2048 = 6144 */
static void test_sts_mid_request(void) {
  static const int slip_late[3] = {-1, 0, 1};
  static const int64_t expect[3] = {10256, 10256, 10257};
  int64_t got[3];
  int k;
  char detail[96];
  for (k = 0; k < 3; k++) {
    trn_ctx *ctx = trn_new();
    int64_t n;
    trn_set_reg(ctx, 0x014, 16u | (8u << 16));
    trn_unit_sts_arm(ctx);
    trn_unit_sts_sfd(ctx, 1000, 32, 0);
    if (slip_late[k] >= 0) trn_unit_sts_slip(ctx, 8208, slip_late[k]);
    for (n = 1000; n < 9000; n++) trn_unit_sts_sample(ctx, n, 1, 0);
    got[k] = trn_sts_query(ctx, TRN_STS_MID_VALID) ? trn_sts_query(ctx, TRN_STS_MID_INDEX) : -1;
    trn_free(ctx);
  }
  snprintf(detail, sizeof(detail), "none %lld, early %lld, late %lld",
           (long long)got[0], (long long)got[1], (long long)got[2]);
  check(got[0] == expect[0] && got[1] == expect[1] && got[2] == expect[2],
        "sts_mid_request", detail);
}

/* A tracking limit of zero leaves the loaded word, the reset limit does not */
static void test_track_limit(void) {
  frame_cfg c;
  run_result limited;
  run_result free_run;
  char detail[160];
  default_frame(&c, 127, 0, 32u);
  c.noise = 2.0;
  c.ppm = 25.0;
  run_case(&c, 20000, 0x0BC, 0, &limited, NULL);
  default_frame(&c, 127, 0, 32u);
  c.noise = 2.0;
  c.ppm = 25.0;
  run_case(&c, 20000, 0, 0, &free_run, NULL);
  snprintf(detail, sizeof(detail),
           "limit 0: loaded %d final %lld, reset limit: loaded %d final %lld",
           report_freq(&limited), (long long)limited.freq, report_freq(&free_run),
           (long long)free_run.freq);
  check(limited.done && free_run.done && limited.freq == report_freq(&limited) &&
            free_run.freq != report_freq(&free_run),
        "track_limit", detail);
}

/* A window programmed shorter than a symbol acts as 2^ceil(log2 P) */
static void test_agc_window_rule(void) {
  frame_cfg c;
  run_result programmed;
  run_result lengthened;
  int same = 1;
  int k;
  char detail[160];
  for (k = 0; k < 2; k++) {
    default_frame(&c, 127, 0, 33u);
    c.agc = 1;
    c.amplitude = 4.0;
    c.noise = 0.5;
    run_case(&c, 20000, 0x048, k ? 0x001001A1u : 0x00100181u,
             k ? &lengthened : &programmed, NULL);
  }
  for (k = 0; k < 16; k++) same &= programmed.words[k] == lengthened.words[k];
  snprintf(detail, sizeof(detail), "code=%u steps=%u same=%d",
           programmed.words[0] & 0xF, (programmed.words[1] >> 8) & 0xFF, same);
  check(programmed.done && same && ((programmed.words[1] >> 8) & 0xFF) > 0,
        "agc_window_rule", detail);
}

/* A CIR below FP_QUALITY ends in the preamble quality error */
static void test_quality(void) {
  frame_cfg c;
  run_result low;
  run_result off;
  char detail[200];
  default_frame(&c, 63, 0, 34u);
  c.noise = 1.0;
  run_case(&c, 20000, 0x08C, 0xFFFFu, &low, NULL);
  default_frame(&c, 63, 0, 34u);
  c.noise = 1.0;
  run_case(&c, 20000, 0x08C, 0u, &off, NULL);
  snprintf(detail, sizeof(detail),
           "code=%u state=%u word1=%08x word4=%08x word6=%08x, off: code=%u word6=%08x",
           low.words[0] & 0xF, (low.words[0] >> 4) & 0xF, low.words[1],
           low.words[4], low.words[6], off.words[0] & 0xF, off.words[6]);
  check(low.done && (low.words[0] & 0xF) == 11 && (low.words[1] & 1) == 0 &&
            low.words[4] == 0 && low.words[7] == 0 && low.words[6] != 0 &&
            low.words[6] == (off.words[6] & 0xFFFF0000u) &&
            (off.words[0] & 0xF) == 0,
        "pre_quality", detail);
}

/* The drift correction keeps a noise-free frame within 8 units */
static void test_drift_fraction(double ppm) {
  frame_cfg c;
  run_result r;
  double marker;
  char name[64];
  char detail[200];
  int64_t expect;
  int64_t got;
  default_frame(&c, 127, 0, 35u);
  c.symbols = 64;
  c.ppm = ppm;
  c.delay = 3000.3;
  run_case(&c, 20000, 0, 0, &r, &marker);
  expect = 7777 + (int64_t)llround(marker * 64.0);
  got = (int64_t)report_ts(&r);
  snprintf(name, sizeof(name), "drift_fraction_%+gppm", ppm);
  snprintf(detail, sizeof(detail), "code=%u slips=%d ts=%lld expect=%lld error=%lld",
           r.words[0] & 0xF, (int8_t)(r.words[1] >> 24), (long long)got,
           (long long)expect, (long long)(got - expect));
  check(r.done && (r.words[0] & 0xF) == 0 && llabs((long long)(got - expect)) <= 8,
        name, detail);
}

/* A stronger path 56 taps after P/4 lies outside the peak window */
static void test_pac_peak_window(void) {
  static const int pattern[8] = {0, 1, 0, -1, 1, 0, 0, -1};
  trn_ctx *ctx = trn_new();
  int period = 2 * 32 * 4;
  int64_t origin = 3 * period + 32;
  int preamble = 10;
  int near_tap = period / 4 + 1;
  int far_tap = period / 4 + 56;
  int64_t n;
  int j;
  unsigned code = 0;
  char detail[160];

  for (j = 0; j < 8; j++)
    code |= (pattern[j] > 0 ? 1u : (pattern[j] < 0 ? 3u : 0u)) << (2 * j);
  trn_set_reg(ctx, 0x014, 32u | (8u << 16));
  trn_set_reg(ctx, 0x018, code);
  trn_unit_pac_arm(ctx);
  trn_unit_pac_coh_start(ctx, origin, 1);
  for (n = period; n < origin + (int64_t)(preamble + 12) * period; n++) {
    int64_t pass = (n - origin) / period;
    int t = (int)((n - origin) % period);
    int value = 0;
    int sign = 1;
    if (n >= origin && pass < preamble + 8) {
      if (pass >= preamble) sign = pattern[pass - preamble];
      if (t == near_tap) value = 300 * sign;
      if (t == far_tap) value = 500 * sign;
    }
    trn_unit_pac_output(ctx, n, value, 0, 0, (uint64_t)n * 64u);
    if (trn_unit_pac_query(ctx, TRN_UNIT_DONE) || trn_unit_pac_query(ctx, TRN_UNIT_ERROR))
      break;
  }
  snprintf(detail, sizeof(detail), "done=%lld peak=%lld expect=%d symbols=%lld",
           (long long)trn_unit_pac_query(ctx, TRN_UNIT_DONE),
           (long long)trn_unit_pac_query(ctx, TRN_UNIT_PEAK_TAP), near_tap,
           (long long)trn_unit_pac_query(ctx, TRN_UNIT_SYMBOLS));
  check(trn_unit_pac_query(ctx, TRN_UNIT_DONE) == 1 &&
            trn_unit_pac_query(ctx, TRN_UNIT_PEAK_TAP) == near_tap,
        "pac_unit_peak_window", detail);
  trn_free(ctx);
}

/* Magnitudes worked by hand through the four vectoring steps */
static void test_fpt_magnitude(void) {
  static const struct {
    int32_t i;
    int32_t q;
    int64_t expect;
  } taps[] = {
      {1, 0, 1191},
      {0, -1, 1191},
      {1, 1, 1685},
      {3, 4, 5958},
      {-4, 3, 5958},
      {4, -3, 5958},
      {21, 28, 41706},
      {-(1 << 27), 0, 1191LL << 27},
      {0, -(1 << 27), 1191LL << 27},
      {-(1 << 27), -(1 << 27), 1685LL << 27},
      {-(1 << 19), -(1 << 19), 1685LL << 19},
      {0, 0, 0}};
  char detail[200] = "";
  double gain = 1024.0;
  double worst_low = 2.0;
  double worst_high = 0.0;
  int ok = 1;
  int k;

  /* Check the hand-worked values */
  for (k = 0; k < (int)(sizeof(taps) / sizeof(taps[0])); k++) {
    int64_t got = trn_model_fpt_magnitude(taps[k].i, taps[k].q);
    if (got != taps[k].expect) {
      ok = 0;
      snprintf(detail, sizeof(detail), "m(%d, %d) = %lld, expected %lld",
               (int)taps[k].i, (int)taps[k].q, (long long)got,
               (long long)taps[k].expect);
      break;
    }
  }
  check(ok, "fpt_magnitude_taps", detail);

  /* Scale random taps by integers and bound them by the amplitude */
  for (k = 1; k <= 4; k++) gain *= sqrt(1.0 + pow(4.0, -k));
  rng_state = 71u;
  ok = 1;
  detail[0] = 0;
  for (k = 0; k < 100000; k++) {
    int32_t i = (int32_t)(uniform() * 2097152.0) - 1048576;
    int32_t q = (int32_t)(uniform() * 2097152.0) - 1048576;
    int32_t scale = 1 + (int32_t)(uniform() * 127.0);
    int64_t m = trn_model_fpt_magnitude(i, q);
    double ratio = (double)m / (gain * sqrt((double)i * i + (double)q * q));
    if (i == 0 && q == 0) continue;
    if (ratio < worst_low) worst_low = ratio;
    if (ratio > worst_high) worst_high = ratio;
    if (trn_model_fpt_magnitude(i * scale, q * scale) != m * scale) {
      ok = 0;
      snprintf(detail, sizeof(detail), "m(%d, %d) times %d differs", (int)i,
               (int)q, (int)scale);
      break;
    }
  }
  if (ok)
    snprintf(detail, sizeof(detail),
             "m / (%.2f A) from %.6f to %.6f over 100,000 taps", gain,
             worst_low, worst_high);
  check(ok && worst_low >= cos(atan(1.0 / 16.0)) - 1e-9 &&
            worst_high <= 1.0 + 1e-9,
        "fpt_magnitude_scaling", detail);
}

/* Path test of the cross-check on a hand-built STS CIR */
static void test_sts_path(void) {
  static const struct {
    const char *name;
    int first;
    int frac;
    int64_t distance;
    int limit;
    int mult;
    int tap;
    int32_t tap_i;
    int32_t tap_q;
    int row_tap;
    int accept;
    int path_tap;
  } cases[] = {
      {"path_near_tap", 130, 10, 640, 128, 0x30, 120, 4, 0, -1, 1, 120},
      {"path_far_tap", 130, 10, 640, 128, 0x30, 121, 0, -4, -1, 1, 120},
      {"path_outside_pair", 130, 10, 640, 128, 0x30, 122, 100, 0, -1, 0, 120},
      {"path_at_mult", 130, 10, 640, 128, 0x30, 120, 3, 0, -1, 0, 120},
      {"path_reference_row", 130, 10, 640, 128, 0x30, 120, 4, 0, 184, 0, 120},
      {"path_reference_wraps", 130, 10, 640, 128, 0x30, 120, 4, 0, 40, 0, 120},
      {"path_reference_not_near", 130, 10, 640, 128, 0x30, 120, 4, 0, 168, 1,
       120},
      {"path_reference_not_far", 130, 10, 640, 128, 0x30, 120, 4, 0, 56, 1,
       120},
      {"path_e_zero", 3, 0, 192, 128, 0x30, 0, 4, 0, -1, 1, 0},
      {"path_e_negative", 2, 0, 200, 128, 0x30, 0, 4, 0, -1, 0, -1},
      {"path_first_negative", -3, 0, 129, 128, 0x30, 0, 4, 0, -1, 0, -1},
      {"path_distance_far", 130, 10, 16384 + 640, 128, 0x30, 120, 4, 0, -1, 0,
       -1},
      {"path_tap_254", 255, 31, 32, 0, 0x30, 255, 4, 0, -1, 1, 254},
      {"path_e_at_end", 255, 31, 31, 0, 0x30, 255, 4, 0, -1, 0, -1},
      {"path_at_plus_limit", 130, 10, 128, 128, 0x30, 0, 0, 0, -1, 1, -1},
      {"path_at_minus_limit", 130, 10, -128, 128, 0x30, 0, 0, 0, -1, 1, -1},
      {"path_below_minus_limit", 130, 10, -129, 128, 0x30, 130, 9000, 0, -1, 0,
       -1},
      {"path_above_limit_empty", 130, 10, 129, 128, 0x30, 0, 1, 0, -1, 0, 128},
      {"path_mult_zero", 130, 10, 640, 128, 0, 120, 9000, 0, -1, 0, -1},
      {"path_limit_zero", 130, 10, 1, 0, 0x10, 130, 2, 0, -1, 1, 130}};
  int k;

  for (k = 0; k < (int)(sizeof(cases) / sizeof(cases[0])); k++) {
    int32_t sts_i[256];
    int32_t sts_q[256];
    char detail[200];
    int path_tap = 0;
    int accept;
    int t;

    /* Every tap at m(1, 0), so that the 16 reference taps sum to 16 * 1191 */
    for (t = 0; t < 256; t++) {
      sts_i[t] = 1;
      sts_q[t] = 0;
    }
    sts_i[cases[k].tap] = cases[k].tap_i;
    sts_q[cases[k].tap] = cases[k].tap_q;
    if (cases[k].row_tap >= 0) sts_i[cases[k].row_tap] = 100;

    accept = trn_model_sts_path(sts_i, sts_q, cases[k].first, cases[k].frac,
                                cases[k].distance, cases[k].limit,
                                cases[k].mult, &path_tap);
    snprintf(detail, sizeof(detail),
             "F_s %d, frac %d, D %lld: %s with tap j %d, expected %s with %d",
             cases[k].first, cases[k].frac, (long long)cases[k].distance,
             accept ? "accepted" : "mismatch", path_tap,
             cases[k].accept ? "accepted" : "mismatch", cases[k].path_tap);
    check(accept == cases[k].accept && path_tap == cases[k].path_tap,
          cases[k].name, detail);
  }
}

/* Reset values of the STS limits */
static void test_sts_limit_resets(void) {
  trn_ctx *ctx = trn_new();
  char detail[100];
  uint32_t limits = trn_get_reg(ctx, 0x084);
  uint32_t path = trn_get_reg(ctx, 0x088);
  snprintf(detail, sizeof(detail), "STS_LIMITS %08x, PATH_LIMIT %08x", limits,
           path);
  check(limits == 0x008003E0u && path == 0x00300080u, "sts_limit_resets",
        detail);
  trn_free(ctx);
}

static int selected(int argc, char **argv, int number) {
  int k;
  if (argc < 2) return 1;
  for (k = 1; k < argc; k++)
    if (atoi(argv[k]) == number) return 1;
  return 0;
}

int main(int argc, char **argv) {
  printf("model self-test: clean frames\n");
  if (selected(argc, argv, 1)) test_clean(31, 0, 3000.0, 0.0);
  if (selected(argc, argv, 2)) test_clean(63, 0, 1234.5, 0.0);
  if (selected(argc, argv, 3)) test_clean(127, 0, 5000.25, 0.0);
  if (selected(argc, argv, 4)) test_clean(31, 1, 2000.75, 0.0);
  if (selected(argc, argv, 5)) test_clean(63, 0, 3000.0, 2e-5);
  if (selected(argc, argv, 6)) test_clean(63, 0, 3000.0, -2e-5);
  printf("model self-test: detection peak\n");
  if (selected(argc, argv, 28)) test_acq_peak(31, 0, 3001.0);
  if (selected(argc, argv, 29)) test_acq_peak(127, 0, 4002.0);
  if (selected(argc, argv, 30)) test_acq_peak(31, 1, 2003.0);
  printf("model self-test: one-sample delay\n");
  if (selected(argc, argv, 7)) test_delay_step(63, 0, 0.0, 0);
  if (selected(argc, argv, 8)) test_delay_step(31, 1, 1e-5, 0);
  if (selected(argc, argv, 24)) test_delay_step(127, 0, 1e-5, 1);
  if (selected(argc, argv, 25)) test_drift_noise(40.0, 6.0, 32);
  printf("model self-test: noise only\n");
  if (selected(argc, argv, 9)) test_noise_only();
  if (selected(argc, argv, 27)) test_noise_floor();
  printf("model self-test: errors and abort\n");
  if (selected(argc, argv, 10)) test_sfd_timeout();
  if (selected(argc, argv, 11)) test_false_sfd();
  if (selected(argc, argv, 116)) test_key_at_sfd();
  if (selected(argc, argv, 12)) test_abort();
  printf("model self-test: channel, drift and AGC\n");
  if (selected(argc, argv, 13)) test_drift(40.0);
  if (selected(argc, argv, 14)) test_drift(-40.0);
  if (selected(argc, argv, 15)) test_multipath(21u);
  if (selected(argc, argv, 16)) test_multipath(22u);
  if (selected(argc, argv, 17)) test_agc("agc_steps_noise", 0.6, 0.5);
  if (selected(argc, argv, 21)) test_agc("agc_steps_sfd_high_snr", 1.5, 0.3);
  printf("model self-test: contexts, tables and speed\n");
  if (selected(argc, argv, 18)) test_contexts();
  if (selected(argc, argv, 19)) test_thr_table();
  if (selected(argc, argv, 31)) test_detector_rules();
  if (selected(argc, argv, 32)) test_detector_tie();
  if (selected(argc, argv, 33)) test_detector_gain();
  printf("model self-test: preamble test and search restart\n");
  if (selected(argc, argv, 91)) test_preamble_passes();
  if (selected(argc, argv, 92)) test_sts_fails(90);
  if (selected(argc, argv, 100)) test_sts_fails(4);
  if (selected(argc, argv, 101)) test_preamble_ratio();
  if (selected(argc, argv, 103)) test_preamble_floor();
  if (selected(argc, argv, 93)) test_restart_fresh();
  if (selected(argc, argv, 94)) test_two_restarts();
  if (selected(argc, argv, 102)) test_restart_gain();
  if (selected(argc, argv, 95)) test_single_symbol();
  if (selected(argc, argv, 108)) test_quarter_products();
  if (selected(argc, argv, 109)) test_candidate_replaced(107);
  if (selected(argc, argv, 110)) test_candidate_replaced(73);
  if (selected(argc, argv, 111)) test_candidate_near(106);
  if (selected(argc, argv, 112)) test_candidate_near(74);
  if (selected(argc, argv, 113)) test_weak_candidate();
  if (selected(argc, argv, 96)) test_pac_search_restart();
  if (selected(argc, argv, 97)) test_sts_then_frame(127, 0, 8);
  if (selected(argc, argv, 98)) test_sts_then_frame(31, 1, 8);
  if (selected(argc, argv, 99)) test_sts_then_frame(63, 0, 1);
  if (selected(argc, argv, 20)) test_speed();
  if (selected(argc, argv, 22)) test_secded();
  if (selected(argc, argv, 23)) test_pac_unit(33);
  if (selected(argc, argv, 26)) test_pac_peak_hold();
  if (selected(argc, argv, 104)) test_preamble_negative();
  if (selected(argc, argv, 117)) test_preamble_commits();
  if (selected(argc, argv, 105)) test_detect_race(31, 0, 8, 3000.0);
  if (selected(argc, argv, 106)) test_detect_race(63, 0, 2, 2001.0);
  if (selected(argc, argv, 107)) test_detect_race(31, 1, 1, 1502.0);
  if (selected(argc, argv, 114)) test_timeout_after_fail();
  if (selected(argc, argv, 115)) test_timeout_replaced();
  printf("model self-test: level and drift\n");
  if (selected(argc, argv, 41)) test_pac_level();
  if (selected(argc, argv, 42)) test_pac_peak_window();
  if (selected(argc, argv, 43)) test_pac_level_no_tag();
  if (selected(argc, argv, 80)) test_pac_level_faint();
  if (selected(argc, argv, 84)) test_pac_false_sfd_sum();
  printf("model self-test: carrier, loop, AGC window and quality\n");
  if (selected(argc, argv, 44)) test_cfo_lags(2, 0.1);
  if (selected(argc, argv, 45)) test_cfo_lags(4, -0.3);
  if (selected(argc, argv, 46)) test_cfo_lags(8, 0.45);
  if (selected(argc, argv, 47)) test_cfo_lags(15, -0.45);
  if (selected(argc, argv, 81)) test_cfo_products();
  if (selected(argc, argv, 82)) test_mid_sample();
  if (selected(argc, argv, 83)) test_sts_mid_request();
  if (selected(argc, argv, 48)) test_track_limit();
  if (selected(argc, argv, 49)) test_agc_window_rule();
  if (selected(argc, argv, 50)) test_quality();
  if (selected(argc, argv, 61)) test_drift_fraction(15.0);
  if (selected(argc, argv, 62)) test_drift_fraction(-15.0);
  if (selected(argc, argv, 63)) test_drift_fraction(40.0);
  if (selected(argc, argv, 64)) test_drift_fraction(-40.0);
  printf("model self-test: AES and STS polarities\n");
  if (selected(argc, argv, 51)) test_aes_fips197();
  if (selected(argc, argv, 52)) test_sts_counter_mode();
  printf("model self-test: first-path magnitude and path test\n");
  if (selected(argc, argv, 71)) test_fpt_magnitude();
  if (selected(argc, argv, 72)) test_sts_path();
  if (selected(argc, argv, 73)) test_sts_limit_resets();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
