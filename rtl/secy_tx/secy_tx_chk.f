rtl/secy_tx/chk/ul_secy_tx_chk.sv
rtl/secy_tx/chk/ul_secy_tx_bind.sv
