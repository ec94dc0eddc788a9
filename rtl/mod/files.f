rtl/mod/mbt_mod_exp2_rom.v
rtl/mod/mbt_mod_exp2.v
rtl/mod/mbt_mod_window.v
rtl/mod/mbt_mod.v
