`verilator_config

// Package constants and functions serve many units, and each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// The assertion macros sample the asynchronous reset in their disable iff clause, which is not a synchronous use.
lint_off -rule SYNCASYNCNET
