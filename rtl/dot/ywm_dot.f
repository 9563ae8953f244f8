+incdir+rtl/include
rtl/dot/ywm_dot_lzc.sv
rtl/dot/ywm_dot_max_tree.sv
rtl/dot/ywm_dot_mul_bank.sv
rtl/dot/ywm_dot_fp4_path.sv
rtl/dot/ywm_dot_select.sv
rtl/dot/ywm_dot_unit.sv
rtl/dot/ywm_dot_array.sv
