rtl/l23/aa_l23.v
