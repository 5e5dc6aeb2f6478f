`verilator_config
// One module per file with the aa_ prefix; file names follow the module.
