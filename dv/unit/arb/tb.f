rtl/pkg/ul_pkg.sv
rtl/if/ul_axi_if.sv
-f rtl/lib/lib.f
-f rtl/lib/lib_chk.f
rtl/top/ul_axi_arb.sv
-f rtl/top/top_chk.f
dv/unit/arb/axi_manager_model.sv
dv/unit/arb/axi_memory_model.sv
dv/unit/arb/tb_axi_arb.sv
