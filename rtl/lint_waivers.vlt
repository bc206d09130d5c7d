`verilator_config

// The shared packages hold every constant of the contract, and no single build reads them all.
lint_off -rule UNUSEDPARAM -file "*rtl/dgn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/dgn_code_rom_pkg.sv"
