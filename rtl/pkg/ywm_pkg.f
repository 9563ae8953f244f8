+incdir+rtl/include
rtl/pkg/ywm_pkg.sv
rtl/pkg/ywm_num_pkg.sv
