`verilator_config

// Each waiver names the file and gives its reason.
