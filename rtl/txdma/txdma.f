rtl/txdma/ul_txdma_pkg.sv
rtl/txdma/ul_txdma_ram_fifo.sv
rtl/txdma/ul_txdma_ring.sv
rtl/txdma/ul_txdma_parse.sv
rtl/txdma/ul_txdma_decode.sv
rtl/txdma/ul_txdma_issue.sv
rtl/txdma/ul_txdma_rd.sv
rtl/txdma/ul_txdma_drain.sv
rtl/txdma/ul_txdma_align.sv
rtl/txdma/ul_txdma_cpl.sv
rtl/txdma/ul_txdma.sv
