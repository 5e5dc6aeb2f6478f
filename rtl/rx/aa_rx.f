rtl/rx/aa_rx.v
