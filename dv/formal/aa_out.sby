[options]
mode bmc
depth 40
timeout 600

[engines]
smtbmc yices

[script]
verilog_defaults -add -formal -overwrite -I rtl/common
read_verilog rtl/out/aa_out.v
read_verilog rtl/common/aa_tmr_copy.v rtl/common/aa_vote.v rtl/common/aa_tmr_reg.v rtl/common/aa_or_tree.v
read_verilog -sv dv/formal/aa_out_fm.sv
prep -top aa_out_fm
script dv/formal/flatten.ys

[files]
rtl ../../rtl
dv/formal ../../dv/formal
