rtl/cmd/ywm_cmd_decode.sv
rtl/cmd/ywm_cmd_queue.sv
rtl/cmd/ywm_cmd_errlog.sv
rtl/cmd/ywm_cmd_regs.sv
rtl/cmd/ywm_cmd.sv
