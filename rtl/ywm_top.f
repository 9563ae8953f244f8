-f rtl/pkg/ywm_pkg.f
-f rtl/common/ywm_common.f
-f rtl/cmd/ywm_cmd.f
-f rtl/bar/ywm_bar.f
-f rtl/tdma/ywm_tdma.f
-f rtl/tmem/ywm_tmem.f
-f rtl/seq/ywm_seq.f
-f rtl/opc/ywm_opc.f
-f rtl/dot/ywm_dot.f
-f rtl/acc/ywm_acc.f
-f rtl/epi/ywm_epi.f
rtl/top/ywm_top.sv
