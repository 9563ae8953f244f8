[tasks]
shared
main
walk
range
tags

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DYWM_NO_ASSERT -I . ywm_pkg.sv ywm_tdma_pkg.sv ywm_tdma_fifo.sv ywm_tdma_walker.sv ywm_tdma_cutter.sv ywm_tdma_reader.sv ywm_tdma_realign.sv ywm_tdma_write_tags.sv ywm_tdma_store.sv ywm_tdma_store_done_formal.sv --top ywm_tdma_store_done_formal
prep -top ywm_tdma_store_done_formal
flatten
cutpoint w:u_store.rb_ready w:u_store.tm_valid w:u_store.acc_valid
async2sync
dffunmap
shared: select -set own t:$assert a:src=ywm_tdma_done_common.svh:* %i
main: select -set own t:$assert a:src=ywm_tdma_store_done_formal.sv:* %i a:group %d
walk: select -set own t:$assert a:group=walk %i
range: select -set own t:$assert a:group=range %i
tags: select -set own t:$assert a:group=tags %i
select -assert-none t:$assert a:group %i a:group=walk a:group=range a:group=tags %u %u %d
select -assert-min 1 @own
chformal -assert -delay 1 t:$assert @own %d
chformal -assert -assert2assume t:$assert @own %d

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
ywm_tdma_done_common.svh
ywm_tdma_store_done_formal.sv
