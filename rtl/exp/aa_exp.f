rtl/exp/aa_exp.v
