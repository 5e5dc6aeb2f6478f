rtl/cal/aa_cal.v
