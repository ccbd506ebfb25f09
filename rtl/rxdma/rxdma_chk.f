rtl/rxdma/chk/ul_rxdma_chk.sv
rtl/rxdma/chk/ul_rxdma_bind.sv
