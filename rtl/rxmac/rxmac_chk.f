rtl/rxmac/chk/ul_rxmac_chk.sv
rtl/rxmac/chk/ul_rxmac_bind.sv
