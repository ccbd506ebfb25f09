rtl/rxmac/ul_rxmac_ts.sv
rtl/rxmac/ul_rxmac_strip.sv
rtl/rxmac/ul_rxmac.sv
