# ============================================================================
# safe_entry.sby : safe-state entry within 8 cycles and the clear rule
# ============================================================================

[tasks]
entry
events

[options]
mode prove
entry: depth 8
events: depth 24

[engines]
smtbmc yices

[script]
entry: read_slang --top safe_entry_formal -I . chk_hist_free.sv chk_bound_free.sv mbt_chk_safe.v mbt_chk.v safe_entry_formal.sv
events: read_slang --top safe_entry_formal -D EVENT_PROOF -I . chk_hist_free.sv chk_bound_free.sv mbt_chk_safe.v mbt_chk.v safe_entry_formal.sv
hierarchy -top safe_entry_formal
setundef -undriven -anyseq
prep -top safe_entry_formal
flatten
opt -full

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_lim_defs.vh
../../rtl/include/mbt_chk_defs.vh
../../rtl/chk/mbt_chk_safe.v
../../rtl/chk/mbt_chk.v
chk_hist_free.sv
chk_bound_free.sv
safe_entry_formal.sv
