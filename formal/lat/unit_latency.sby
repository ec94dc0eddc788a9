# ============================================================================
# unit_latency.sby : fixed valid-in to valid-out latency of each unit
# ============================================================================

[tasks]
log
red
ang
zrf
fit
mod
lim
chk
log_min
zrf_min
fit_min
mod_min
log_cover     log cover
red_cover     red cover
ang_cover     ang cover
zrf_cover     zrf cover
fit_cover     fit cover
mod_cover     mod cover
lim_cover     lim cover
chk_cover     chk cover
log_min_cover log_min cover
zrf_min_cover zrf_min cover
fit_min_cover fit_min cover
mod_min_cover mod_min cover

[options]
~cover: mode prove
cover: mode cover
log: depth 15
red: depth 9
ang: depth 13
zrf: depth 20
fit: depth 28
mod: depth 20
lim: depth 11
chk: depth 9
log_min: depth 15
zrf_min: depth 4
fit_min: depth 28
mod_min: depth 20
log_cover: depth 16
red_cover: depth 10
ang_cover: depth 30
zrf_cover: depth 36
fit_cover: depth 44
mod_cover: depth 36
lim_cover: depth 27
chk_cover: depth 25
log_min_cover: depth 16
zrf_min_cover: depth 20
fit_min_cover: depth 44
mod_min_cover: depth 36

[engines]
smtbmc yices

[script]
log: read_slang --top unit_latency_formal -D UNIT_LOG -I . mbt_log_lntab.v mbt_log_bhc.v mbt_log.v spacing_cover.sv record_spacing.sv unit_latency_formal.sv
red: read_slang --top unit_latency_formal -D UNIT_RED -I . mbt_red.v spacing_cover.sv record_spacing.sv unit_latency_formal.sv
ang: read_slang --top unit_latency_formal -D RECORD_SEQ -D UNIT_ANG -I . mbt_sincos_rom.v mbt_sincos.v mbt_ang_div.v mbt_step_mul.v mbt_ang.v spacing_cover.sv record_spacing.sv unit_latency_formal.sv
zrf: read_slang --top unit_latency_formal -D RECORD_SEQ -D REC_FIFO=u_unit.g_zref.u_core.u_fifo -D UNIT_ZRF -I . ram_sp_free.sv mbt_fifo.v mbt_step_mul.v mbt_zrf_core.v mbt_zrf.v spacing_cover.sv record_spacing.sv unit_latency_formal.sv
fit: read_slang --top unit_latency_formal -D RECORD_SEQ -D REC_FIFO=u_unit.u_queue -D UNIT_FIT -I . ram_sp_free.sv mbt_fifo.v mbt_sincos_rom.v mbt_sincos.v mbt_fit_recip_rom.v mbt_fit_sums.v mbt_fit_opp.v mbt_fit_solve.v mbt_fit.v spacing_cover.sv record_spacing.sv unit_latency_formal.sv
mod: read_slang --top unit_latency_formal -D RECORD_SEQ -D REC_FIFO=u_unit.u_fifo -D UNIT_MOD -I . mbt_fifo.v mbt_mod_exp2_rom.v mbt_mod_exp2.v mbt_mod_window.v mbt_mod.v spacing_cover.sv record_spacing.sv unit_latency_formal.sv
lim: read_slang --top unit_latency_formal -D RECORD_SEQ -D UNIT_LIM -I . ram_sp_free.sv mbt_lim_decay.v mbt_lim_bound.v mbt_lim_hist.v mbt_lim.v spacing_cover.sv record_spacing.sv unit_latency_formal.sv
chk: read_slang --top unit_latency_formal -D RECORD_SEQ -D UNIT_CHK -I . ram_sp_free.sv mbt_chk_bound.v mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v spacing_cover.sv record_spacing.sv unit_latency_formal.sv
log_min: read_slang --top unit_latency_formal -D UNIT_LOG -G OPTION_ON=0 -I . mbt_log_lntab.v mbt_log_bhc.v mbt_log.v spacing_cover.sv record_spacing.sv unit_latency_formal.sv
zrf_min: read_slang --top unit_latency_formal -D RECORD_SEQ -D UNIT_ZRF -G OPTION_ON=0 -I . ram_sp_free.sv mbt_fifo.v mbt_step_mul.v mbt_zrf_core.v mbt_zrf.v spacing_cover.sv record_spacing.sv unit_latency_formal.sv
fit_min: read_slang --top unit_latency_formal -D RECORD_SEQ -D REC_FIFO=u_unit.u_queue -D UNIT_FIT -G OPTION_ON=0 -I . ram_sp_free.sv mbt_fifo.v mbt_sincos_rom.v mbt_sincos.v mbt_fit_recip_rom.v mbt_fit_sums.v mbt_fit_opp.v mbt_fit_solve.v mbt_fit.v spacing_cover.sv record_spacing.sv unit_latency_formal.sv
mod_min: read_slang --top unit_latency_formal -D RECORD_SEQ -D REC_FIFO=u_unit.u_fifo -D UNIT_MOD -G OPTION_ON=0 -I . mbt_fifo.v mbt_mod_exp2_rom.v mbt_mod_exp2.v mbt_mod_window.v mbt_mod.v spacing_cover.sv record_spacing.sv unit_latency_formal.sv
hierarchy -top unit_latency_formal
setundef -undriven -anyseq
prep -top unit_latency_formal
flatten
memory_map
splitcells
opt -full

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_log_defs.vh
../../rtl/include/mbt_red_defs.vh
../../rtl/include/mbt_ang_defs.vh
../../rtl/include/mbt_zrf_defs.vh
../../rtl/include/mbt_fit_defs.vh
../../rtl/include/mbt_mod_defs.vh
../../rtl/include/mbt_lim_defs.vh
../../rtl/include/mbt_chk_defs.vh
../../rtl/common/mbt_fifo.v
../../rtl/common/mbt_step_mul.v
../../rtl/log/mbt_log_lntab.v
../../rtl/log/mbt_log_bhc.v
../../rtl/log/mbt_log.v
../../rtl/red/mbt_red.v
../../rtl/ang/mbt_sincos_rom.v
../../rtl/ang/mbt_sincos.v
../../rtl/ang/mbt_ang_div.v
../../rtl/ang/mbt_ang.v
../../rtl/zrf/mbt_zrf_core.v
../../rtl/zrf/mbt_zrf.v
../../rtl/fit/mbt_fit_recip_rom.v
../../rtl/fit/mbt_fit_sums.v
../../rtl/fit/mbt_fit_opp.v
../../rtl/fit/mbt_fit_solve.v
../../rtl/fit/mbt_fit.v
../../rtl/mod/mbt_mod_exp2_rom.v
../../rtl/mod/mbt_mod_exp2.v
../../rtl/mod/mbt_mod_window.v
../../rtl/mod/mbt_mod.v
../../rtl/lim/mbt_lim_decay.v
../../rtl/lim/mbt_lim_bound.v
../../rtl/lim/mbt_lim_hist.v
../../rtl/lim/mbt_lim.v
../../rtl/chk/mbt_chk_bound.v
../../rtl/chk/mbt_chk_decay.v
../../rtl/chk/mbt_chk_hist.v
../../rtl/chk/mbt_chk_safe.v
../../rtl/chk/mbt_chk.v
ram_sp_free.sv
../common/spacing_cover.sv
../common/record_spacing.sv
unit_latency_formal.sv
