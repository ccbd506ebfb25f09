rtl/gcm/chk/ul_gcm_ref_pkg.sv
rtl/gcm/chk/ul_aes_stage_chk.sv
rtl/gcm/chk/ul_gf128_mul_chk.sv
rtl/gcm/chk/ul_ghash_chk.sv
rtl/gcm/chk/ul_gcm_chk.sv
rtl/gcm/chk/ul_keystore_chk.sv
rtl/gcm/chk/ul_gcm_bind.sv
