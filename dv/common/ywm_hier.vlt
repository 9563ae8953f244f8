`verilator_config

// The dot array instantiates this unit 64 times with at most two parameter sets,
// so each set is verilated and compiled once and shared by every instance.
hier_block -module "ywm_dot_unit"

// Each block gets a generated wrapper that the top model reads in. Its lines are
// not design lines, so they are left out of coverage.
coverage_off -file "*Vywm_dot_unit_*"
