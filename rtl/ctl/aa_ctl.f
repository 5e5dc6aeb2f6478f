rtl/ctl/aa_ctl_filter.v
rtl/ctl/aa_ctl_i2c.v
rtl/ctl/aa_ctl_phase.v
rtl/ctl/aa_ctl_regs.v
rtl/ctl/aa_ctl_counters.v
rtl/ctl/aa_ctl.v
