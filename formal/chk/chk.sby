# ============================================================================
# chk.sby : checker caps, budget, heat and safe-state entry, N = 16
# ============================================================================

[tasks]
caps
budget
heat_count heat
heat_pipe heat
heat_state heat
heat_lemma heat
heat_bound heat
heat_test heat
heat300_count heat heat300
heat300_pipe heat heat300
heat300_state heat heat300
heat300_lemma heat heat300
heat300_bound heat heat300
heat300_round heat heat300
heat300_cap heat heat300
heat300_test heat heat300
safe

[options]
~safe: mode prove
caps: depth 4
budget: depth 4
heat: depth 1
safe: mode bmc
safe: depth 40

[engines]
~heat300: smtbmc bitwuzla
heat300: smtbmc bitwuzla -- --noincr

[script]
caps: read_slang --top chk_formal -D CAPS_PROOF -I . mbt_ram_sp.v mbt_chk_bound.v mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
budget: read_slang --top chk_formal -D BUDGET_PROOF -I . mbt_ram_sp.v mbt_chk_bound.v mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
heat_count: read_slang --top chk_formal -D HEAT_GROUP=HEAT_COUNT -D HEAT_PROOF -D BOUND_K=320 -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
heat_pipe: read_slang --top chk_formal -D HEAT_GROUP=HEAT_PIPE -D HEAT_PROOF -D BOUND_K=320 -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
heat_state: read_slang --top chk_formal -D HEAT_GROUP=HEAT_STATE -D HEAT_PROOF -D BOUND_K=320 -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
heat_lemma: read_slang --top chk_formal -D HEAT_GROUP=HEAT_LEMMA -D HEAT_PROOF -D BOUND_K=320 -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
heat_bound: read_slang --top chk_formal -D HEAT_GROUP=HEAT_BOUND -D HEAT_PROOF -D BOUND_K=320 -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
heat_test: read_slang --top chk_formal -D HEAT_GROUP=HEAT_TEST -D HEAT_PROOF -D BOUND_K=320 -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
heat300_count: read_slang --top chk_formal -D HEAT_GROUP=HEAT_COUNT -D HEAT_PROOF -D FIXED_COEFFICIENTS -D BOUND_K=300 -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
heat300_pipe: read_slang --top chk_formal -D HEAT_GROUP=HEAT_PIPE -D HEAT_PROOF -D FIXED_COEFFICIENTS -D BOUND_K=300 -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
heat300_state: read_slang --top chk_formal -D HEAT_GROUP=HEAT_STATE -D HEAT_PROOF -D FIXED_COEFFICIENTS -D BOUND_K=300 -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
heat300_lemma: read_slang --top chk_formal -D HEAT_GROUP=HEAT_LEMMA -D HEAT_PROOF -D FIXED_COEFFICIENTS -D BOUND_K=300 -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
heat300_bound: read_slang --top chk_formal -D HEAT_GROUP=HEAT_BOUND -D HEAT_PROOF -D FIXED_COEFFICIENTS -D BOUND_K=300 -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
heat300_round: read_slang --top chk_formal -D HEAT_GROUP=HEAT_ROUND -D HEAT_PROOF -D FIXED_COEFFICIENTS -D BOUND_K=300 -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
heat300_cap: read_slang --top chk_formal -D HEAT_GROUP=HEAT_CAP -D HEAT_PROOF -D FIXED_COEFFICIENTS -D BOUND_K=300 -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
heat300_test: read_slang --top chk_formal -D HEAT_GROUP=HEAT_TEST -D HEAT_PROOF -D FIXED_COEFFICIENTS -D BOUND_K=300 -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
safe: read_slang --top chk_formal -D SAFE_PROOF -I . mbt_ram_sp.v mbt_chk_bound.v mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
hierarchy -top chk_formal
proc
flatten
caps: cutpoint chk_formal/w:u_chk.mbt_chk_bound_s5
caps: cutpoint chk_formal/w:u_chk.u_hist.mbt_chk_heat
caps: cutpoint chk_formal/w:u_chk.u_hist.mbt_chk_sum
budget: cutpoint chk_formal/w:u_chk.mbt_chk_bound_s5
budget: cutpoint chk_formal/w:u_chk.u_hist.mbt_chk_heat
budget: cutpoint chk_formal/w:u_chk.u_hist.mbt_chk_ref
heat: cutpoint chk_formal/w:u_chk.u_bound.free_bound
heat: cutpoint chk_formal/w:u_chk.u_hist.mbt_chk_sum
heat: cutpoint chk_formal/w:u_chk.u_hist.mbt_chk_ref
prep -top chk_formal
memory_map
opt_clean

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
../common/heat_bound_free.sv
../common/heat_proof.svh
../common/spec_history.svh
../common/heat_terms.svh
../common/heat_line.svh
chk_formal.sv
