# ============================================================================
# safe_setpoint.sby : slew and safe setpoint of limiter and checker
# ============================================================================

[tasks]
setpoint

[options]
mode prove
depth 30

[engines]
smtbmc yices

[script]
read_slang --top safe_setpoint_formal -I . mbt_ram_sp.v mbt_lim_decay.v mbt_lim_bound.v mbt_lim_hist.v mbt_lim.v mbt_chk_bound.v mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v safe_setpoint_formal.sv
hierarchy -top safe_setpoint_formal
proc
flatten
cutpoint safe_setpoint_formal/w:u_lim.mbt_lim_bound_s5
cutpoint safe_setpoint_formal/w:u_lim.u_hist.mbt_lim_sum
cutpoint safe_setpoint_formal/w:u_chk.mbt_chk_bound_s5
cutpoint safe_setpoint_formal/w:u_chk.u_hist.mbt_chk_sum
cutpoint safe_setpoint_formal/w:u_chk.mbt_chk_heat_after_s4
prep -top safe_setpoint_formal
memory_map
opt_clean

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_lim_defs.vh
../../rtl/include/mbt_chk_defs.vh
../../rtl/common/mbt_ram_sp.v
../../rtl/lim/mbt_lim_decay.v
../../rtl/lim/mbt_lim_bound.v
../../rtl/lim/mbt_lim_hist.v
../../rtl/lim/mbt_lim.v
../../rtl/chk/mbt_chk_bound.v
../../rtl/chk/mbt_chk_decay.v
../../rtl/chk/mbt_chk_hist.v
../../rtl/chk/mbt_chk_safe.v
../../rtl/chk/mbt_chk.v
safe_setpoint_formal.sv
