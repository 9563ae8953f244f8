[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DYWM_NO_ASSERT -I . ywm_pkg.sv ywm_tdma_pkg.sv ywm_tdma_fifo.sv ywm_tdma_walker.sv ywm_tdma_cutter.sv ywm_tdma_reader.sv ywm_tdma_realign.sv ywm_tdma_write_tags.sv ywm_tdma_store.sv ywm_tdma_store_formal.sv --top ywm_tdma_store_formal
prep -top ywm_tdma_store_formal
flatten
cutpoint w:u_store.burst_valid w:u_store.burst w:u_store.ctx_killed_q w:u_store.ctx_acc_q w:u_store.u_write_tags.tag_overlap w:u_store.rb_ready w:u_store.tm_valid w:u_store.acc_valid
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
../../../rtl/tdma/ywm_tdma_write_tags.sv
../../../rtl/tdma/ywm_tdma_store.sv
ywm_tdma_store_formal.sv
