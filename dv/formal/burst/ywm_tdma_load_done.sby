[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 18

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3

[script]
prove: read_slang -DYWM_NO_ASSERT -I . ywm_pkg.sv ywm_tdma_pkg.sv ywm_tdma_fifo.sv ywm_tdma_walker.sv ywm_tdma_cutter.sv ywm_tdma_fill.sv ywm_tdma_load.sv ywm_tdma_load_done_formal.sv --top ywm_tdma_load_done_formal
bmc: read_slang -DYWM_NO_ASSERT -DYWM_FORMAL_BMC -I . ywm_pkg.sv ywm_tdma_pkg.sv ywm_tdma_fifo.sv ywm_tdma_walker.sv ywm_tdma_cutter.sv ywm_tdma_fill.sv ywm_tdma_load.sv ywm_tdma_load_done_formal.sv --top ywm_tdma_load_done_formal
prep -top ywm_tdma_load_done_formal
flatten
async2sync
dffunmap

[files]
../../../rtl/include/ywm_assert.svh
../../../rtl/pkg/ywm_pkg.sv
../../../rtl/tdma/ywm_tdma_pkg.sv
../../../rtl/tdma/ywm_tdma_fifo.sv
../../../rtl/tdma/ywm_tdma_walker.sv
../../../rtl/tdma/ywm_tdma_cutter.sv
../../../rtl/tdma/ywm_tdma_fill.sv
../../../rtl/tdma/ywm_tdma_load.sv
ywm_tdma_load_done_formal.sv
