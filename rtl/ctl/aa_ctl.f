rtl/ctl/aa_ctl.v
