# ============================================================================
# glk_frames.sby : one in-order frame per record, latency bound
# ============================================================================

[tasks]
order
latency
lowered

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
order: read_slang --top glk_frames_formal -G LATENCY=0 -I . mbt_fifo.v mbt_ram_sp.v crc32_step_free.sv mbt_glk_tx.v mbt_glk_acktab.v mbt_glk_rbmon.v mbt_glk.v glk_frames_formal.sv
lowered: read_slang --top glk_frames_formal -G LATENCY=0 -D LOWERED_PROOF -I . mbt_fifo.v mbt_ram_sp.v crc32_step_free.sv mbt_glk_tx.v mbt_glk_acktab.v mbt_glk_rbmon.v mbt_glk.v glk_frames_formal.sv
latency: read_slang --top glk_frames_formal -G LATENCY=1 -I . mbt_fifo.v mbt_ram_sp.v crc32_step_free.sv mbt_glk_tx.v mbt_glk_acktab.v mbt_glk_rbmon.v mbt_glk.v glk_frames_formal.sv
hierarchy -top glk_frames_formal
setundef -undriven -anyseq
prep -top glk_frames_formal
flatten
memory_map
opt -fast

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_glk_defs.vh
../../rtl/common/mbt_fifo.v
../../rtl/common/mbt_ram_sp.v
../../rtl/glk/mbt_glk_tx.v
../../rtl/glk/mbt_glk_acktab.v
../../rtl/glk/mbt_glk_rbmon.v
../../rtl/glk/mbt_glk.v
crc32_step_free.sv
glk_frames_formal.sv
