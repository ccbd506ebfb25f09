rtl/pkg/ul_pkg.sv
rtl/if/ul_axi_if.sv
rtl/if/ul_cfg_if.sv
rtl/if/ul_gh_if.sv
rtl/if/ul_head_if.sv
rtl/if/ul_keyrd_if.sv
rtl/if/ul_ks_if.sv
rtl/if/ul_page_if.sv
rtl/if/ul_rel_if.sv
rtl/if/ul_rxbuf_if.sv
rtl/if/ul_rxs_if.sv
rtl/if/ul_sfd_if.sv
rtl/if/ul_time_if.sv
rtl/if/ul_txcpl_if.sv
rtl/if/ul_txpace_if.sv
rtl/if/ul_txrd_if.sv
rtl/if/ul_txs_if.sv
-f rtl/lib/lib.f
-f rtl/csr/csr.f
-f rtl/phc/phc.f
-f rtl/txdma/txdma.f
-f rtl/txbuf/txbuf.f
-f rtl/txsched/txsched.f
-f rtl/secy_tx/secy_tx.f
-f rtl/gcm/gcm.f
-f rtl/txmac/txmac.f
-f rtl/rxmac/rxmac.f
-f rtl/secy_rx/secy_rx.f
-f rtl/rxdma/rxdma.f
rtl/top/ul_axi_arb.sv
rtl/top/ul_top.sv
