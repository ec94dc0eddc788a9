rtl/lim/mbt_lim_decay.v
rtl/lim/mbt_lim_bound.v
rtl/lim/mbt_lim_hist.v
rtl/lim/mbt_lim.v
