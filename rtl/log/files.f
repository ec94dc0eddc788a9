rtl/log/mbt_log_lntab.v
rtl/log/mbt_log_bhc.v
rtl/log/mbt_log.v
