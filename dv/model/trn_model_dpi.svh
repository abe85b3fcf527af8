// Trnava-UWB model DPI imports

import "DPI-C" function void trn_model_set_reg(
  input int unsigned addr,
  input int unsigned value
);
import "DPI-C" function void trn_model_arm(input longint unsigned time0);
import "DPI-C" function int trn_model_push(
  input byte i0,
  input byte q0,
  input byte i1,
  input byte q1,
  input byte i2,
  input byte q2,
  input bit tb_sync,
  input longint unsigned tb_time
);
import "DPI-C" function void trn_model_ram_flip(
  input int tap,
  input longint n
);
import "DPI-C" function int unsigned trn_model_report_word(input int k);
import "DPI-C" function int trn_model_cir_i(input int tap);
import "DPI-C" function int trn_model_cir_q(input int tap);
import "DPI-C" function int trn_model_rf_gain();
import "DPI-C" function int trn_model_done();
import "DPI-C" function int trn_model_sts_cir_i(input int tap);
import "DPI-C" function int trn_model_sts_cir_q(input int tap);
import "DPI-C" function longint trn_model_sts_query(input int item);
import "DPI-C" function int unsigned trn_model_aes_word(
  input int unsigned key0,
  input int unsigned key1,
  input int unsigned key2,
  input int unsigned key3,
  input int unsigned in0,
  input int unsigned in1,
  input int unsigned in2,
  input int unsigned in3,
  input int word
);
import "DPI-C" function longint trn_model_trace(input int item);
import "DPI-C" function longint trn_model_acq_candidate(
  input int number,
  input int item
);
import "DPI-C" function int trn_model_acq_testing(input longint cycle);
import "DPI-C" function int trn_model_packet_words();
import "DPI-C" function int unsigned trn_model_packet_word(input int k);
import "DPI-C" function int trn_model_packet_keep(input int k);
import "DPI-C" function longint trn_model_fpt_query(input int item);
import "DPI-C" function longint trn_model_pld_query(input int item);
import "DPI-C" function void trn_model_vit_clear();
import "DPI-C" function void trn_model_vit_pair(
  input int soft_a,
  input int soft_b
);
import "DPI-C" function int trn_model_vit_decode(input int end_step);
import "DPI-C" function int trn_model_vit_bit(input int t);
import "DPI-C" function int trn_model_pld_soft(input int coded_bit);
import "DPI-C" function longint trn_model_pld_track_event(
  input int number,
  input int item
);
