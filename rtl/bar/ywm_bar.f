rtl/bar/ywm_bar.sv
