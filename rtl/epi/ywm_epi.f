+incdir+rtl/include
rtl/epi/ywm_epi_lzc.sv
rtl/epi/ywm_epi_cvt.sv
rtl/epi/ywm_epi_fma.sv
rtl/epi/ywm_epi_lane.sv
rtl/epi/ywm_epi_amax.sv
rtl/epi/ywm_epi_vec.sv
rtl/epi/ywm_epi_pack.sv
rtl/epi/ywm_epi.sv
