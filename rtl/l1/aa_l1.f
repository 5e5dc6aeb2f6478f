rtl/l1/aa_l1.v
