rtl/pkg/ul_pkg.sv
rtl/if/ul_cfg_if.sv
-f rtl/lib/lib.f
-f rtl/lib/lib_chk.f
rtl/txsched/ul_txsched_gcl_pkg.sv
rtl/txsched/ul_txsched_gcl_build.sv
rtl/txsched/ul_txsched_gcl_change.sv
rtl/txsched/ul_txsched_gcl_nolist.sv
rtl/txsched/ul_txsched_gcl_search.sv
rtl/txsched/ul_txsched_gcl_close.sv
rtl/txsched/ul_txsched_gcl.sv
rtl/txsched/chk/ul_txsched_gcl_chk.sv
rtl/txsched/chk/ul_txsched_gcl_bind.sv
dv/unit/txsched_gcl/tb_txsched_gcl.sv
