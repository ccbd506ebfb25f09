rtl/secy_rx/ul_secy_rx_pkg.sv
rtl/secy_rx/ul_secy_rx_pn.sv
rtl/secy_rx/ul_secy_rx_ram_fifo.sv
rtl/secy_rx/ul_secy_rx_parse.sv
rtl/secy_rx/ul_secy_rx_crypto.sv
rtl/secy_rx/ul_secy_rx_ghfeed.sv
rtl/secy_rx/ul_secy_rx_dec.sv
rtl/secy_rx/ul_secy_rx_commit.sv
rtl/secy_rx/ul_secy_rx.sv
