[tasks]
owner
balance
sums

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
owner: chparam -set CHECK_SUMS 0 -set CHECK_BALANCE 0 aa_clus_fm
balance: chparam -set CHECK_SUMS 0 -set CHECK_OWNER 0 aa_clus_fm
sums: chparam -set CHECK_OWNER 0 -set CHECK_BALANCE 0 -set FIXED_TABLE 1 aa_clus_fm
prep -top aa_clus_fm
script dv/formal/flatten.ys

[files]
rtl ../../rtl
dv/formal ../../dv/formal
