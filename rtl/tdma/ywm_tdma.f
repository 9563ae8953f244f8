+incdir+rtl/include
rtl/tdma/ywm_tdma_pkg.sv
rtl/tdma/ywm_tdma_fifo.sv
rtl/tdma/ywm_tdma_walker.sv
rtl/tdma/ywm_tdma_cutter.sv
rtl/tdma/ywm_tdma_reader.sv
rtl/tdma/ywm_tdma_realign.sv
rtl/tdma/ywm_tdma_fill.sv
rtl/tdma/ywm_tdma_load.sv
rtl/tdma/ywm_tdma_write_tags.sv
rtl/tdma/ywm_tdma_store.sv
rtl/tdma/ywm_tdma.sv
