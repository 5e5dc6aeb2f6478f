[options]
mode prove
timeout 1200

# Merge the register copies that signal correspondence proves equal from reset before
# PDR starts. The proof injects no upsets, so the three copies of every register are
# equal, and merging them cuts the PDR time to about a third.
[engines]
abc scorr; pdr

[script]
verilog_defaults -add -formal -I rtl/common
read_verilog rtl/common/aa_tmr_copy.v rtl/common/aa_vote.v rtl/common/aa_tmr_reg.v rtl/common/aa_or_tree.v
read_verilog rtl/ctl/aa_ctl_phase.v rtl/out/aa_out.v
read_verilog -sv dv/formal/aa_ctl_phase_fm.sv
prep -top aa_ctl_phase_fm
script dv/formal/flatten.ys

[files]
rtl ../../rtl
dv/formal ../../dv/formal
