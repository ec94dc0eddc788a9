rtl/ecg/mbt_ecg_trig.v
rtl/ecg/mbt_ecg_rr.v
rtl/ecg/mbt_ecg_hist.v
rtl/ecg/mbt_ecg_set.v
rtl/ecg/mbt_ecg_phase.v
rtl/ecg/mbt_ecg.v
