rtl/ang/mbt_sincos_rom.v
rtl/ang/mbt_sincos.v
rtl/ang/mbt_ang_div.v
rtl/ang/mbt_ang.v
