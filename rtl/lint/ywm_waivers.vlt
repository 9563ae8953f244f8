`verilator_config

// Package constants and functions serve many units, and each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
