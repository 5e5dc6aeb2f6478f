`verilator_config
// Register copies are written by the upset injector through the scope table
public_flat_rw -module "aa_tmr_copy" -var "value_reg"
