[gold]
read_slang -DYWM_NO_ASSERT -I gold gold/ywm_pkg.sv gold/ywm_tdma_pkg.sv gold/ywm_tdma_walker.sv --top ywm_tdma_walker
prep -top ywm_tdma_walker
async2sync

[gate]
read_slang -DYWM_NO_ASSERT -I gate gate/ywm_pkg.sv gate/ywm_tdma_pkg.sv gate/ywm_tdma_walker.sv --top ywm_tdma_walker
prep -top ywm_tdma_walker
async2sync

[strategy sat]
use sat
depth 5
