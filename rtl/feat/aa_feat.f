rtl/feat/aa_feat_lead.v
rtl/feat/aa_feat_log.v
rtl/feat/aa_feat_recip.v
rtl/feat/aa_feat_project.v
rtl/feat/aa_feat_wsum.v
rtl/feat/aa_feat_moments.v
rtl/feat/aa_feat_ratio.v
rtl/feat/aa_feat_std.v
rtl/feat/aa_feat_shape.v
rtl/feat/aa_feat.v
