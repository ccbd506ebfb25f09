rtl/pkg/ul_pkg.sv
rtl/if/ul_cfg_if.sv
rtl/if/ul_axi_if.sv
rtl/if/ul_rxbuf_if.sv
-f rtl/lib/lib.f
-f rtl/lib/lib_chk.f
-f rtl/rxdma/rxdma.f
-f rtl/rxdma/rxdma_chk.f
dv/unit/rxdma/rxdma_tb_pkg.sv
dv/unit/rxdma/rxdma_axi_memory.sv
dv/unit/rxdma/tb_rxdma.sv
