rtl/txbuf/chk/ul_txbuf_chk.sv
rtl/txbuf/chk/ul_txbuf_bind.sv
