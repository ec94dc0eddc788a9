rtl/ing/mbt_ing_frame.v
rtl/ing/mbt_ing_corr.v
rtl/ing/mbt_ing_repl.v
rtl/ing/mbt_ing.v
