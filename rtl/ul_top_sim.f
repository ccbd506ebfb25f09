-f rtl/ul_top.f
-f rtl/lib/lib_chk.f
-f rtl/top/top_chk.f
-f rtl/csr/csr_chk.f
-f rtl/phc/phc_chk.f
-f rtl/txdma/txdma_chk.f
-f rtl/txbuf/txbuf_chk.f
-f rtl/txsched/txsched_chk.f
-f rtl/secy_tx/secy_tx_chk.f
-f rtl/gcm/gcm_chk.f
-f rtl/txmac/txmac_chk.f
-f rtl/rxmac/rxmac_chk.f
-f rtl/secy_rx/secy_rx_chk.f
-f rtl/rxdma/rxdma_chk.f
