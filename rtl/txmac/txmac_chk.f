rtl/txmac/chk/ul_txmac_chk.sv
rtl/txmac/chk/ul_txmac_bind.sv
