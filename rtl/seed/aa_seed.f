rtl/seed/aa_seed_merge.v
rtl/seed/aa_seed.v
