[tasks]
word
bits

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal -sv -I rtl/common rtl/common/aa_tmr_copy.v rtl/common/aa_tmr_reg.v
read_verilog -formal -sv dv/formal/aa_tmr_reg_fm.sv
word: chparam -set WE_W 1 aa_tmr_reg_fm
bits: chparam -set WE_W 3 aa_tmr_reg_fm
prep -top aa_tmr_reg_fm
script dv/formal/inject.ys

[files]
rtl ../../rtl
dv/formal ../../dv/formal
