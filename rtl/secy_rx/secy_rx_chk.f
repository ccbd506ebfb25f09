rtl/secy_rx/chk/ul_secy_rx_chk.sv
rtl/secy_rx/chk/ul_secy_rx_pn_chk.sv
rtl/secy_rx/chk/ul_secy_rx_commit_chk.sv
rtl/secy_rx/chk/ul_secy_rx_ram_fifo_chk.sv
rtl/secy_rx/chk/ul_secy_rx_parse_chk.sv
rtl/secy_rx/chk/ul_secy_rx_bind.sv
