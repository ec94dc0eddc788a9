rtl/reg/mbt_reg_mul.v
rtl/reg/mbt_reg_div.v
rtl/reg/mbt_reg_valid.v
rtl/reg/mbt_reg_evt.v
rtl/reg/mbt_reg_apb.v
rtl/reg/mbt_reg_ctl.v
rtl/reg/mbt_reg_stats.v
rtl/reg/mbt_reg.v
