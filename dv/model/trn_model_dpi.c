/* Trnava-UWB model DPI entry points */

#include <stddef.h>

#include "trn_model.h"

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

unsigned int trn_model_report_word(int k) {
  return trn_report_word(trn_dpi_ctx(), k);
}

int trn_model_cir_i(int tap) { return trn_cir_i(trn_dpi_ctx(), tap); }

int trn_model_cir_q(int tap) { return trn_cir_q(trn_dpi_ctx(), tap); }

int trn_model_rf_gain(void) { return trn_rf_gain(trn_dpi_ctx()); }

int trn_model_done(void) { return trn_done(trn_dpi_ctx()); }

long long trn_model_trace(int item) {
  return (long long)trn_trace(trn_dpi_ctx(), item);
}
