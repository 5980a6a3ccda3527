+incdir+rtl/include
rtl/common/npl_rst_sync.v
rtl/common/npl_ram_sp.v
rtl/common/npl_ram_sp_tiles.v
rtl/common/npl_ram_sp_macro.v
rtl/top/npl_top.v
rtl/key/npl_key_sbox.v
rtl/key/npl_key_aes.v
rtl/key/npl_key_store.v
rtl/key/npl_key_kdf.v
rtl/key/npl_key.v
rtl/rrc/npl_rrc.v
