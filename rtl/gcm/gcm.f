rtl/gcm/ul_aes_sbox.sv
rtl/gcm/ul_aes_round.sv
rtl/gcm/ul_aes_keystep.sv
rtl/gcm/ul_aes_stage.sv
rtl/gcm/ul_aes_pipe.sv
rtl/gcm/ul_clmul_kara.sv
rtl/gcm/ul_gf128_reduce.sv
rtl/gcm/ul_gf128_mul.sv
rtl/gcm/ul_ghash.sv
rtl/gcm/ul_gcm_ctx.sv
rtl/gcm/ul_gcm_hgen.sv
rtl/gcm/ul_gcm.sv
rtl/gcm/ul_keystore.sv
