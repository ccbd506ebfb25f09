rtl/pkg/ul_pkg.sv
rtl/if/ul_cfg_if.sv
rtl/if/ul_axi_if.sv
rtl/if/ul_page_if.sv
rtl/if/ul_txcpl_if.sv
-f rtl/lib/lib.f
-f rtl/lib/lib_chk.f
-f rtl/txdma/txdma.f
-f rtl/txdma/txdma_chk.f
dv/unit/txdma/tb_txdma.sv
