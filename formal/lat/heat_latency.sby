# ============================================================================
# heat_latency.sby : limiter record to heat update, fixed latency
# ============================================================================

[tasks]
heat
heat_cover cover

[options]
~cover: mode prove
~cover: depth 22
cover: mode cover
cover: depth 38

[engines]
smtbmc yices

[script]
read_slang --top heat_latency_formal -I . ram_sp_free.sv mbt_lim_decay.v mbt_lim_bound.v mbt_lim_hist.v mbt_lim.v mbt_chk_bound.v mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v spacing_cover.sv record_spacing.sv heat_latency_formal.sv
hierarchy -top heat_latency_formal
setundef -undriven -anyseq
prep -top heat_latency_formal
flatten
memory_map
splitcells
opt -full

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_lim_defs.vh
../../rtl/include/mbt_chk_defs.vh
../../rtl/include/mbt_reg_defs.vh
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
heat_latency_formal.sv
