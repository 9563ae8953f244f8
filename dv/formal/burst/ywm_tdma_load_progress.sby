[tasks]
bmc
cover
bmc_retire

[options]
bmc: mode bmc
bmc: depth 29
cover: mode cover
cover: depth 28
bmc_retire: mode bmc
bmc_retire: depth 58
bmc_retire: skip 57

[engines]
smtbmc --nopresat yices

[script]
~bmc_retire: read_slang -DYWM_NO_ASSERT -DFORMAL -I . ywm_pkg.sv ywm_tdma_pkg.sv ywm_tdma_fifo.sv ywm_tdma_walker.sv ywm_tdma_cutter.sv ywm_tdma_fill.sv ywm_tdma_load.sv ywm_tdma_load_progress_formal.sv --top ywm_tdma_load_progress_formal
bmc_retire: read_slang -DYWM_NO_ASSERT -DFORMAL -DYWM_PROOF_RETIRE -I . ywm_pkg.sv ywm_tdma_pkg.sv ywm_tdma_fifo.sv ywm_tdma_walker.sv ywm_tdma_cutter.sv ywm_tdma_fill.sv ywm_tdma_load.sv ywm_tdma_load_progress_formal.sv --top ywm_tdma_load_progress_formal
prep -top ywm_tdma_load_progress_formal
flatten
cutpoint w:u_load.u_walker.coord_acc_q w:u_load.u_walker.range_acc_q w:u_load.u_walker.range_mcand_q w:u_load.u_walker.range_mplier_q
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
ywm_tdma_load_progress_formal.sv
