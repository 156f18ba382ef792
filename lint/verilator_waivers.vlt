`verilator_config
// Waivers for `verilator --lint-only -Wall`, each with its reason.
