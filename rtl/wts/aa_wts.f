+incdir+rtl/wts
rtl/wts/aa_wts_fold.v
rtl/wts/aa_wts_array.v
rtl/wts/aa_wts_store.v
rtl/wts/aa_wts_swap.v
rtl/wts/aa_wts_crc.v
rtl/wts/aa_wts.v
