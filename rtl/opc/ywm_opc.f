+incdir+rtl/include
rtl/opc/ywm_opc.sv
