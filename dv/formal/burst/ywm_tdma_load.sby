[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DYWM_NO_ASSERT -I . ywm_pkg.sv ywm_tdma_pkg.sv ywm_tdma_fifo.sv ywm_tdma_walker.sv ywm_tdma_cutter.sv ywm_tdma_fill.sv ywm_tdma_load.sv ywm_tdma_load_formal.sv --top ywm_tdma_load_formal
prep -top ywm_tdma_load_formal
flatten
cutpoint w:u_load.burst_valid w:u_load.burst w:u_load.fault_q w:u_load.r_drop w:u_load.bb_pop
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
ywm_tdma_load_formal.sv
