[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DYWM_NO_ASSERT -DFORMAL -I . ywm_pkg.sv ywm_tdma_pkg.sv ywm_tdma_fifo.sv ywm_tdma_write_tags.sv ywm_tdma_write_tags_formal.sv --top ywm_tdma_write_tags_formal
prep -top ywm_tdma_write_tags_formal
flatten
async2sync
dffunmap

[files]
../../../rtl/include/ywm_assert.svh
../../../rtl/pkg/ywm_pkg.sv
../../../rtl/tdma/ywm_tdma_pkg.sv
../../../rtl/tdma/ywm_tdma_fifo.sv
../../../rtl/tdma/ywm_tdma_write_tags.sv
ywm_tdma_write_tags_formal.sv
