[tasks]
shared
main
walk
rows
stages
bounds
tags
beats
lead
tail

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DYWM_NO_ASSERT -I . ywm_pkg.sv ywm_tdma_pkg.sv ywm_tdma_fifo.sv ywm_tdma_walker.sv ywm_tdma_cutter.sv ywm_tdma_fill.sv ywm_tdma_load.sv ywm_tdma_load_done_formal.sv --top ywm_tdma_load_done_formal
prep -top ywm_tdma_load_done_formal
flatten
async2sync
dffunmap
shared: select -set own t:$assert a:src=ywm_tdma_done_common.svh:* %i
main: select -set own t:$assert a:src=ywm_tdma_load_done_formal.sv:* %i a:group %d
walk: select -set own t:$assert a:group=walk %i
rows: select -set own t:$assert a:group=rows %i
stages: select -set own t:$assert a:group=stages %i
bounds: select -set own t:$assert a:group=bounds %i
tags: select -set own t:$assert a:group=tags %i
beats: select -set own t:$assert a:group=beats %i
lead: select -set own t:$assert a:group=lead %i
tail: select -set own t:$assert a:group=tail %i
select -assert-none t:$assert a:group %i a:group=walk a:group=rows a:group=stages a:group=bounds a:group=tags a:group=beats a:group=lead a:group=tail %u %u %u %u %u %u %u %d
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
../../../rtl/tdma/ywm_tdma_fill.sv
../../../rtl/tdma/ywm_tdma_load.sv
ywm_tdma_done_common.svh
ywm_tdma_load_done_formal.sv
