rtl/zrf/mbt_zrf_core.v
rtl/zrf/mbt_zrf.v
