rtl/tmem/ywm_tmem.sv
