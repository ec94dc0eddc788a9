rtl/red/mbt_red.v
