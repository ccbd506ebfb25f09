rtl/rxdma/ul_rxdma_pkg.sv
rtl/rxdma/ul_rxdma_desc.sv
rtl/rxdma/ul_rxdma_place.sv
rtl/rxdma/ul_rxdma_read.sv
rtl/rxdma/ul_rxdma_dwin.sv
rtl/rxdma/ul_rxdma_cpl.sv
rtl/rxdma/ul_rxdma_wr.sv
rtl/rxdma/ul_rxdma.sv
