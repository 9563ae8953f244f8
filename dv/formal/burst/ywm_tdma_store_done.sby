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
prove: read_slang -DYWM_NO_ASSERT -I . ywm_pkg.sv ywm_tdma_pkg.sv ywm_tdma_fifo.sv ywm_tdma_walker.sv ywm_tdma_cutter.sv ywm_tdma_reader.sv ywm_tdma_realign.sv ywm_tdma_store.sv ywm_tdma_store_done_formal.sv --top ywm_tdma_store_done_formal
bmc: read_slang -DYWM_NO_ASSERT -DYWM_FORMAL_BMC -I . ywm_pkg.sv ywm_tdma_pkg.sv ywm_tdma_fifo.sv ywm_tdma_walker.sv ywm_tdma_cutter.sv ywm_tdma_reader.sv ywm_tdma_realign.sv ywm_tdma_store.sv ywm_tdma_store_done_formal.sv --top ywm_tdma_store_done_formal
prep -top ywm_tdma_store_done_formal
flatten
cutpoint w:u_store.rb_ready w:u_store.tm_valid w:u_store.acc_valid
async2sync
dffunmap

[files]
../../../rtl/include/ywm_assert.svh
../../../rtl/pkg/ywm_pkg.sv
../../../rtl/tdma/ywm_tdma_pkg.sv
../../../rtl/tdma/ywm_tdma_fifo.sv
../../../rtl/tdma/ywm_tdma_walker.sv
../../../rtl/tdma/ywm_tdma_cutter.sv
../../../rtl/tdma/ywm_tdma_reader.sv
../../../rtl/tdma/ywm_tdma_realign.sv
../../../rtl/tdma/ywm_tdma_store.sv
ywm_tdma_store_done_formal.sv
