+incdir+rtl/common
rtl/common/aa_tmr_copy.v
rtl/common/aa_vote.v
rtl/common/aa_tmr_reg.v
rtl/common/aa_sync.v
rtl/common/aa_reset_chain.v
rtl/common/aa_reset_sync.v
rtl/common/aa_delay.v
rtl/common/aa_or_tree.v
rtl/common/aa_requant.v
-f rtl/ctl/aa_ctl.f
-f rtl/wts/aa_wts.f
-f rtl/rx/aa_rx.f
-f rtl/cal/aa_cal.f
-f rtl/seed/aa_seed.f
-f rtl/clus/aa_clus.f
-f rtl/feat/aa_feat.f
-f rtl/l1/aa_l1.f
-f rtl/l23/aa_l23.f
-f rtl/exp/aa_exp.f
-f rtl/out/aa_out.f
rtl/aa_top.v
