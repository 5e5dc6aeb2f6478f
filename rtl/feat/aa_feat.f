rtl/feat/aa_feat.v
