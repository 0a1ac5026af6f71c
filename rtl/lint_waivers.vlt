`verilator_config
// Lint waivers, each with the reason it is safe

// The package also gives sizes to testbenches and software, which the RTL
// does not read
lint_off -rule UNUSEDPARAM -file "*ldw_pkg.sv"
