+incdir+rtl/include
rtl/epi/ywm_epi.sv
