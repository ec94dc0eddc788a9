# ============================================================================
# chk.sby : checker caps, exact heat and safe-state entry, 16-entry ring
# ============================================================================

[tasks]
caps16
caps2
caps16_short
caps2_short
heat
safe

[options]
mode bmc
caps16: depth 44
caps2: depth 44
caps16_short: depth 24
caps2_short: depth 24
heat: depth 28
safe: depth 40

[engines]
smtbmc bitwuzla

[script]
caps16: read_slang --top chk_formal -D NVIEWS=16 -I . mbt_ram_sp.v mbt_chk_bound.v mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
caps16_short: read_slang --top chk_formal -D NVIEWS=16 -I . mbt_ram_sp.v mbt_chk_bound.v mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
caps2: read_slang --top chk_formal -D NVIEWS=2 -I . mbt_ram_sp.v mbt_chk_bound.v mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
caps2_short: read_slang --top chk_formal -D NVIEWS=2 -I . mbt_ram_sp.v mbt_chk_bound.v mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
heat: read_slang --top chk_formal -D NVIEWS=16 -D HEAT_PROOF -I . mbt_ram_sp.v mbt_chk_bound.v mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
safe: read_slang --top chk_formal -D NVIEWS=16 -D SAFE_PROOF -I . mbt_ram_sp.v mbt_chk_bound.v mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
prep -flatten -top chk_formal

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_lim_defs.vh
../../rtl/include/mbt_chk_defs.vh
../../rtl/common/mbt_ram_sp.v
../../rtl/chk/mbt_chk_bound.v
../../rtl/chk/mbt_chk_decay.v
../../rtl/chk/mbt_chk_hist.v
../../rtl/chk/mbt_chk_safe.v
../../rtl/chk/mbt_chk.v
chk_formal.sv
