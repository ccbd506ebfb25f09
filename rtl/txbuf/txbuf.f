rtl/txbuf/ul_txbuf_pages.sv
rtl/txbuf/ul_txbuf_queue.sv
rtl/txbuf/ul_txbuf.sv
