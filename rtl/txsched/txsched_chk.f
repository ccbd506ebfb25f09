rtl/txsched/chk/ul_txsched_chk.sv
rtl/txsched/chk/ul_txsched_bind.sv
