rtl/clus/aa_clus.v
