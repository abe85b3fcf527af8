+incdir+rtl/common
rtl/common/trn_rst_sync.v
rtl/common/trn_clk_gate.v
rtl/common/trn_ram_sp256x64.v
rtl/common/trn_rf_128x64.v
rtl/common/trn_secded_enc.v
rtl/common/trn_secded_dec.v
rtl/common/trn_slip_track.v
