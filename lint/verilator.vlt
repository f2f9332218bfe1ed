`verilator_config

// The package holds constants for every unit, and no one build reads all of them.
lint_off -rule UNUSEDPARAM -file "*gsi_pkg.sv"

// The header helpers take the whole header parcel and read only the fields they decode.
lint_off -rule UNUSEDSIGNAL -file "*gsi_pkg.sv" -match "*Bits of function variable are not used*"
