rtl/secy_tx/ul_secy_tx_pkg.sv
rtl/secy_tx/ul_secy_tx_pn.sv
rtl/secy_tx/ul_secy_tx_ksreq.sv
rtl/secy_tx/ul_secy_tx_front.sv
rtl/secy_tx/ul_secy_tx_cipher.sv
rtl/secy_tx/ul_secy_tx_out.sv
rtl/secy_tx/ul_secy_tx.sv
