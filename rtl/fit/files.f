rtl/fit/mbt_fit_recip_rom.v
rtl/fit/mbt_fit_sums.v
rtl/fit/mbt_fit_opp.v
rtl/fit/mbt_fit_solve.v
rtl/fit/mbt_fit.v
