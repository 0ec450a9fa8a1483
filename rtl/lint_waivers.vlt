`verilator_config

// Lint waivers, each with its reason above it

// The packages hold constants for every unit, the testbench and the register
// header, so one build need not read all of them
lint_off -rule UNUSEDPARAM -file "*pkg/ndb_*pkg.sv"
