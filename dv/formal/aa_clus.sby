[tasks]
owner
balance
ring1
ring2

[options]
mode bmc
depth 11
timeout 900

[engines]
smtbmc yices

[script]
verilog_defaults -add -formal -overwrite -I rtl/common
read_verilog rtl/common/aa_tmr_copy.v rtl/common/aa_tmr_reg.v rtl/common/aa_or_tree.v
read_verilog_file_list -f rtl/clus/aa_clus.f
read_verilog -sv dv/formal/aa_clus_fm.sv
owner: chparam -set CHECK_RINGS 0 aa_clus_fm
balance: chparam -set CHECK_OWNER 0 -set CHECK_RINGS 1 -set GRID 48'h818181818181 aa_clus_fm
ring1: chparam -set CHECK_OWNER 0 -set CHECK_RINGS 2 -set GRID 48'h818181818181 aa_clus_fm
ring2: chparam -set CHECK_OWNER 0 -set CHECK_RINGS 4 -set GRID 48'h818181818181 aa_clus_fm
prep -top aa_clus_fm
script dv/formal/flatten.ys

[files]
rtl ../../rtl
dv/formal ../../dv/formal
