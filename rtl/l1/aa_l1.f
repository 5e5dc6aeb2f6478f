rtl/l1/aa_requant.v
rtl/l1/aa_l1.v
