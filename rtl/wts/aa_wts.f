rtl/wts/aa_wts.v
