+incdir+rtl/include
rtl/common/mbt_rst_sync.v
rtl/common/mbt_ram_sp.v
rtl/common/mbt_fifo.v
rtl/common/mbt_view_join.v
rtl/common/mbt_crc32_step.v
rtl/common/mbt_step_mul.v
rtl/common/mbt_sync.v
-f rtl/reg/files.f
-f rtl/ing/files.f
-f rtl/log/files.f
-f rtl/red/files.f
-f rtl/ang/files.f
-f rtl/zrf/files.f
-f rtl/fit/files.f
-f rtl/mod/files.f
-f rtl/lim/files.f
-f rtl/chk/files.f
-f rtl/glk/files.f
-f rtl/ecg/files.f
rtl/top/mbt_top.v
