# ============================================================================
# lim_caps.sby : limiter cap invariants, 16-entry ring
# ============================================================================

[tasks]
caps16
caps2
heat

[options]
mode bmc
caps16: depth 44
caps2: depth 44
heat: depth 28

[engines]
smtbmc bitwuzla

[script]
caps16: read_slang --top lim_caps_formal -D NVIEWS=16 -I . mbt_ram_sp.v mbt_lim_decay.v mbt_lim_bound.v mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
caps2: read_slang --top lim_caps_formal -D NVIEWS=2 -I . mbt_ram_sp.v mbt_lim_decay.v mbt_lim_bound.v mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
heat: read_slang --top lim_caps_formal -D NVIEWS=16 -D HEAT_PROOF -I . mbt_ram_sp.v mbt_lim_decay.v mbt_lim_bound.v mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
prep -flatten -top lim_caps_formal

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_lim_defs.vh
../../rtl/common/mbt_ram_sp.v
../../rtl/lim/mbt_lim_decay.v
../../rtl/lim/mbt_lim_bound.v
../../rtl/lim/mbt_lim_hist.v
../../rtl/lim/mbt_lim.v
lim_caps_formal.sv
