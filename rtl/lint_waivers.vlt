`verilator_config
// Lint waivers, each with the reason it is safe
