+incdir+rtl/wts
rtl/wts/aa_wts_or_bytes.v
rtl/wts/aa_wts_const.v
rtl/wts/aa_wts_array.v
rtl/wts/aa_wts_store.v
rtl/wts/aa_wts_swap.v
rtl/wts/aa_wts.v
