+incdir+rtl/include
rtl/common/ywm_rst_sync.sv
rtl/common/ywm_ram_1p.sv
rtl/common/ywm_ram_1r1w.sv
rtl/common/ywm_fifo.sv
