# The logic holds no state, so a depth of 1 covers every input value

[options]
mode bmc
depth 1

[engines]
smtbmc yices

[script]
read_slang ul_gcm_ref_pkg.sv ul_aes_sbox.sv ul_aes_sbox_prop.sv --top ul_aes_sbox_prop
prep -top ul_aes_sbox_prop

[files]
../../../rtl/gcm/chk/ul_gcm_ref_pkg.sv
../../../rtl/gcm/ul_aes_sbox.sv
ul_aes_sbox_prop.sv
