rtl/seed/aa_seed.v
