rtl/pkg/ul_pkg.sv
rtl/if/ul_cfg_if.sv
rtl/if/ul_time_if.sv
rtl/if/ul_rxs_if.sv
rtl/lib/ul_crc32_64.sv
-f rtl/rxmac/rxmac.f
-f rtl/rxmac/rxmac_chk.f
dv/unit/rxmac/tb_rxmac.sv
