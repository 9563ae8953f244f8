`verilator_config

// Testbench wrappers and unit testbenches are not part of the design, so only rtl/ is measured.
coverage_off -file "dv/*"
