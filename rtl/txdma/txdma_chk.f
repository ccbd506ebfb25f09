rtl/txdma/chk/ul_txdma_chk.sv
rtl/txdma/chk/ul_txdma_bind.sv
