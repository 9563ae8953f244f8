rtl/acc/ywm_acc.sv
