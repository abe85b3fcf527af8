[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc boolector

[script]
prove: read_slang -I. trn_ram_free.sv trn_secded_enc.v trn_secded_dec.v trn_pac_ram.v trn_pac_lane.v trn_pac_peak.v trn_pac_rmw.v trn_pac_div.v trn_pac_metric.v trn_pac_sfd.v trn_pac_tagq.v trn_pac_slipq.v trn_pac_ports.v trn_pac_commit.v trn_pac_restart.v trn_pac_pass.v trn_pac_issue.v trn_pac_result.v trn_pac_post.v trn_pac_ctrl.v trn_pac.v trn_pac_hold_formal.sv --top trn_pac_hold_formal
cover: read_slang -DTRN_COVER -I. trn_ram_free.sv trn_secded_enc.v trn_secded_dec.v trn_pac_ram.v trn_pac_lane.v trn_pac_peak.v trn_pac_rmw.v trn_pac_div.v trn_pac_metric.v trn_pac_sfd.v trn_pac_tagq.v trn_pac_slipq.v trn_pac_ports.v trn_pac_commit.v trn_pac_restart.v trn_pac_pass.v trn_pac_issue.v trn_pac_result.v trn_pac_post.v trn_pac_ctrl.v trn_pac.v trn_pac_hold_formal.sv --top trn_pac_hold_formal
prep -top trn_pac_hold_formal

[files]
../../rtl/include/trn_defs.vh
../../rtl/include/trn_pac_defs.vh
../../rtl/common/trn_common.vh
../../rtl/common/trn_secded_enc.v
../../rtl/common/trn_secded_dec.v
../../rtl/pac/trn_pac_ram.v
../../rtl/pac/trn_pac_lane.v
../../rtl/pac/trn_pac_peak.v
../../rtl/pac/trn_pac_rmw.v
../../rtl/pac/trn_pac_div.v
../../rtl/pac/trn_pac_metric.v
../../rtl/pac/trn_pac_sfd.v
../../rtl/pac/trn_pac_tagq.v
../../rtl/pac/trn_pac_slipq.v
../../rtl/pac/trn_pac_ports.v
../../rtl/pac/trn_pac_restart.v
../../rtl/pac/trn_pac_pass.v
../../rtl/pac/trn_pac_issue.v
../../rtl/pac/trn_pac_result.v
../../rtl/pac/trn_pac_post.v
../../rtl/pac/trn_pac_commit.v
../../rtl/pac/trn_pac_ctrl.v
../../rtl/pac/trn_pac.v
trn_ram_free.sv
trn_pac_hold_formal.sv
