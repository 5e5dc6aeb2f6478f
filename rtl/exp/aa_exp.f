+incdir+rtl/exp
rtl/exp/aa_exp_merge.v
rtl/exp/aa_exp_iter.v
rtl/exp/aa_exp_cordic.v
rtl/exp/aa_exp_energy.v
rtl/exp/aa_exp_scale.v
rtl/exp/aa_exp.v
