`verilator_config

// The shared packages hold every constant of the contract, and no single build reads them all.
lint_off -rule UNUSEDPARAM -file "*rtl/dgn_pkg.sv"

// The range assertion of a FIFO whose depth is one below a power of two compares against the
// largest count.
lint_off -rule CMPCONST -file "*rtl/dgn_fifo.sv"
