[gold]
read_slang -DYWM_NO_ASSERT -I gold gold/ywm_pkg.sv gold/ywm_tdma_pkg.sv gold/ywm_tdma_cutter.sv --top ywm_tdma_cutter
prep -top ywm_tdma_cutter
async2sync

[gate]
read_slang -DYWM_NO_ASSERT -I gate gate/ywm_pkg.sv gate/ywm_tdma_pkg.sv gate/ywm_tdma_cutter.sv --top ywm_tdma_cutter
prep -top ywm_tdma_cutter
async2sync

[strategy sat]
use sat
depth 5
