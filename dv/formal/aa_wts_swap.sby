[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
verilog_defaults -add -formal -I rtl/common -I rtl/wts
read_verilog rtl/common/aa_tmr_copy.v rtl/common/aa_tmr_reg.v rtl/common/aa_or_tree.v
read_verilog rtl/wts/aa_wts_swap.v
read_verilog -sv dv/formal/aa_wts_swap_fm.sv
prep -top aa_wts_swap_fm
script dv/formal/flatten.ys

[files]
rtl ../../rtl
dv/formal ../../dv/formal
