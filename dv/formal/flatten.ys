# Flatten through the kept register copies, and make undefined constants free
setattr -mod -unset keep_hierarchy *
flatten
setundef -undriven -anyseq
setundef -anyseq
opt_clean
