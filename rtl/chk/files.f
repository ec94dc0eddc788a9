rtl/chk/mbt_chk_bound.v
rtl/chk/mbt_chk_decay.v
rtl/chk/mbt_chk_hist.v
rtl/chk/mbt_chk_safe.v
rtl/chk/mbt_chk.v
