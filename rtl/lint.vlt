`verilator_config
// Lint waivers for the shipped builds, one line each with its reason
// Package constants are shared by every unit, and each unit uses only a subset
lint_off -rule UNUSEDPARAM -file "*rtl/afa_pkg.sv"
