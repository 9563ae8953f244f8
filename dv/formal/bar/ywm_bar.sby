[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DYWM_NO_ASSERT -I . ywm_pkg.sv ywm_bar.sv ywm_bar_formal.sv --top ywm_bar_formal
prep -top ywm_bar_formal
async2sync
dffunmap

[files]
../../../rtl/include/ywm_assert.svh
../../../rtl/pkg/ywm_pkg.sv
../../../rtl/bar/ywm_bar.sv
ywm_bar_formal.sv
