# Unit clock and port budgets at 560 MHz
set clk_period 1786
create_clock -name core_clock -period $clk_period [get_ports clk]

# Each group below is one kind of net between units in aa_top, with the time in ps after the
# clock edge by which it is valid at its latest (max) and changes at its earliest (min). The
# receiving unit sees these as input delays. The driving unit must meet them, so its output
# delays are the rest of the cycle (max) and the negated earliest change (min). Both sides of
# a boundary therefore add up to exactly one cycle. A latest arrival is the driver's clock
# insertion delay, clock-to-output and output buffering, plus its logic after the register
# where there is any. The earliest arrival is one fast-corner clock-to-output, or more where
# logic always follows the register, counted from the clock at a register of this unit.
set budget_groups {}
proc budget {outputs inputs latest earliest} {
  lappend ::budget_groups [list $outputs $inputs $latest $earliest]
}

# Chip pins, registered outside the core
budget {} {s_strobe s_fcmd i2c_scl i2c_sda s_link_data} 400 20
budget {m_data m_valid} {} 1000 20
budget {i2c_sda_oe} {} 1000 20

# Reset trees from the synchronizers of aa_top, and their vote for aa_rx
budget {} {rst_tree} 450 20
budget {} {rst} 550 40

# Voted phase, fanned out to every unit from the copies in aa_ctl
budget {phase} {phase} 550 40

# Phase, lock and late-slot copies, each a register of aa_ctl
budget {phase_copy locked_copy late_slot_copy} {phase_copy locked_copy late_slot_copy} 450 20

# Fill flag, voted in aa_ctl
budget {fill_done} {fill_done} 650 40

# Crossing state and commands, voted in aa_ctl, where the bunch count needs the most
budget {xs_bc xs_bc_synced xs_cmd_bc0 xs_cmd_resync xs_cmd_link_reset xs_cmd_swap} \
  {xs_bc xs_bc_synced xs_cmd_bc0 xs_cmd_resync xs_cmd_link_reset xs_cmd_swap} 750 40

# Link configuration, voted register file fields of aa_ctl
budget {cfg_link_delay cfg_link_mask cfg_tp_enable cfg_tp_links cfg_tp_cells} \
  {cfg_link_delay cfg_link_mask cfg_tp_enable cfg_tp_links cfg_tp_cells} 550 40

# Bank access from the I2C target of aa_ctl, decoded from its voted state in the same cycle
budget {wts_req wts_we wts_addr wts_wdata ctl_arm_set ctl_arm_clr} \
  {wts_req wts_we wts_addr wts_wdata ctl_arm_set ctl_arm_clr} 800 40

# Bank status, read byte and CRC results, voted in aa_wts
budget {wts_done wts_ack wts_rdata wts_armed wts_active_bank wts_unarmed_swap \
  wts_refused wts_swapped wts_upset wts_crc_a wts_crc_b wts_fresh_a wts_fresh_b} \
  {wts_done wts_ack wts_rdata wts_armed wts_active_bank wts_unarmed_swap \
  wts_refused wts_swapped wts_upset wts_crc_a wts_crc_b wts_fresh_a wts_fresh_b} 650 40

# Blocked flag, voted in aa_wts and closed in the same cycle by the crossing start that
# aa_wts decodes from the voted phase, so it follows the phase by a compare and two gates
budget {wts_blocked} {wts_blocked} 800 40

# Section buses, voted copies through the bank select of the reading stage
set sections {cal_gain cal_thr seed_thr seed_nbr clus_nbr feat_offset feat_scale feat_shift
  l1_weight l1_bias l1_mult l1_shift l2_weight l2_bias l2_mult l2_shift
  head_weight head_bias head_mult head_shift out_eshift out_qthr out_bank}
budget $sections $sections 800 40

# Crossing records between pipeline units, each leaving a pipeline register
set records {rx_codes rx_link_bad rx_bc rx_status
  cal_energy cal_sat cal_total cal_link_bad cal_bc cal_status
  seed_idx seed_valid seed_energy seed_sat seed_total seed_link_bad seed_bc seed_status
  clus_ring clus_valid clus_seed_idx clus_sum clus_sum_r0 clus_sum_r1 clus_sum_r2
  clus_cnt clus_cnt_r1 clus_cnt_r2 clus_cnt_sat clus_link_err clus_unclustered clus_total
  clus_energy clus_bc clus_status
  feat_x feat_valid feat_sat l1_act l1_valid
  l23_corr l23_quality l23_valid l23_flags l23_du l23_dv
  exp_energy exp_quality exp_valid exp_flags exp_du exp_dv}
budget $records $records 450 20

# Layer-one flags and the head's position clip, gated by a slot valid register after the
# clip registers
budget {l1_flags l23_pos_clip} {l1_flags l23_pos_clip} 550 20

# Link events for the counters and status registers of aa_ctl
budget {rx_link_err rx_misaligned rx_offset rx_upset} {rx_link_err rx_misaligned rx_offset rx_upset} \
  550 20

# Copy disagreement of the pipeline units, each from its registered comparison tree
budget {upset} {pipe_upset} 550 20

# Sideband into the delay lines of aa_top, and out of them to aa_exp and aa_out
budget {sb_energy sb_u sb_v sb_link_err sb_bc sb_status} {} 600 20
budget {} {sb_energy sb_u sb_v sb_link_err sb_bc sb_status} 450 20

# Output events, combinational from the phase copies through the valid vote of aa_out
budget {out_evt_valid out_evt_crossing out_evt_clusters} {out_evt_valid out_evt_crossing out_evt_clusters} \
  850 40

# Apply the groups to the ports of this unit, and stop on a port without a budget
proc port_groups {ports} {
  set groups [dict create]
  foreach port $ports {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} name
    dict lappend groups $name $port
  }
  return $groups
}
# Count the earliest arrivals from the clock pin of one register of the unit, because the
# launching register sits on the same balanced tree. From the ideal edge, every input of a
# unit with a deep tree fails hold by the whole insertion delay (255 ps on the link inputs of
# aa_rx at the slow corner), and the repair runs out of buffers.
set hold_reference [lindex [all_registers -clock_pins] 0]

set unit_inputs [port_groups [all_inputs -no_clocks]]
set unit_outputs [port_groups [all_outputs]]
set budgeted [dict create]
foreach group $budget_groups {
  lassign $group outputs inputs latest earliest
  foreach name $inputs {
    if {[dict exists $unit_inputs $name]} {
      set ports [dict get $unit_inputs $name]
      set_input_delay -max $latest -clock core_clock $ports
      set_input_delay -min $earliest -clock core_clock -reference_pin $hold_reference $ports
      dict set budgeted $name 1
    }
  }
  foreach name $outputs {
    if {[dict exists $unit_outputs $name]} {
      set ports [dict get $unit_outputs $name]
      set_output_delay -max [expr {$clk_period - $latest}] -clock core_clock $ports
      set_output_delay -min [expr {-$earliest}] -clock core_clock -reference_pin $hold_reference \
        $ports
      dict set budgeted $name 1
    }
  }
}
foreach name [concat [dict keys $unit_inputs] [dict keys $unit_outputs]] {
  if {![dict exists $budgeted $name]} {
    error "constraint: port $name has no budget"
  }
}
