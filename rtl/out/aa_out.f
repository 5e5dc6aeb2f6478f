rtl/out/aa_out.v
