[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl/common rtl/common/aa_tmr_copy.v rtl/common/aa_tmr_reg.v rtl/common/aa_sync.v rtl/common/aa_or_tree.v rtl/ctl/aa_ctl_filter.v rtl/ctl/aa_ctl_i2c.v aa_ctl_i2c_reach.sv --top aa_ctl_i2c_reach
prep -top aa_ctl_i2c_reach
setattr -mod -unset keep_hierarchy *
flatten
setundef -undriven -anyseq
opt_clean

[files]
rtl ../../rtl
aa_ctl_i2c_reach.sv
