[options]
mode prove
timeout 1200

[engines]
abc pdr

[script]
verilog_defaults -add -formal -I gold/rtl/common
read_verilog gold/rtl/common/aa_tmr_copy.v gold/rtl/common/aa_tmr_reg.v gold/rtl/common/aa_sync.v
read_verilog gold/rtl/ctl/aa_ctl_filter.v gold/rtl/ctl/aa_ctl_i2c.v gate/aa_ctl_i2c_gate.v
read_verilog -sv aa_ctl_i2c_miter.sv
prep -top aa_ctl_i2c_miter
setattr -mod -unset keep_hierarchy *
flatten
setundef -undriven -anyseq
opt_clean

[files]
gold
gate
aa_ctl_i2c_miter.sv
