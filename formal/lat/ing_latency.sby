# ============================================================================
# ing_latency.sby : ingest token to corrected sample, fixed latency
# ============================================================================

[tasks]
stream
close
stream_cover stream cover
close_cover  close cover

[options]
~cover: mode prove
cover: mode cover
stream: depth 10
close: depth 12
stream_cover: depth 30
close_cover: depth 50

[engines]
smtbmc yices

[script]
stream: read_slang --top ing_latency_formal -I . ram_sp_free.sv crc32_step_free.sv mbt_ing_frame.v mbt_ing_corr.v mbt_ing_repl.v mbt_ing.v ing_model.sv ing_latency_formal.sv
close: read_slang --top ing_latency_formal -D ING_CLOSE -I . ram_sp_free.sv crc32_step_free.sv mbt_ing_frame.v mbt_ing_corr.v mbt_ing_repl.v mbt_ing.v ing_model.sv ing_latency_formal.sv
hierarchy -top ing_latency_formal
setundef -undriven -anyseq
prep -top ing_latency_formal
flatten
opt -full

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_ing_defs.vh
../../rtl/ing/mbt_ing_frame.v
../../rtl/ing/mbt_ing_corr.v
../../rtl/ing/mbt_ing_repl.v
../../rtl/ing/mbt_ing.v
ram_sp_free.sv
ing_model.sv
../glk/crc32_step_free.sv
ing_latency_formal.sv
