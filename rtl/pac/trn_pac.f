+incdir+rtl/include
rtl/pac/trn_pac_ram.v
rtl/pac/trn_pac_lane.v
rtl/pac/trn_pac_peak.v
rtl/pac/trn_pac_rmw.v
rtl/pac/trn_pac_div.v
rtl/pac/trn_pac_metric.v
rtl/pac/trn_pac_sfd.v
rtl/pac/trn_pac_tagq.v
rtl/pac/trn_pac_slipq.v
rtl/pac/trn_pac_ports.v
rtl/pac/trn_pac_commit.v
rtl/pac/trn_pac_restart.v
rtl/pac/trn_pac_pass.v
rtl/pac/trn_pac_issue.v
rtl/pac/trn_pac_result.v
rtl/pac/trn_pac_post.v
rtl/pac/trn_pac_ctrl.v
rtl/pac/trn_pac.v
