# ============================================================================
# lim_caps.sby : limiter cap, budget and heat invariants, N = 16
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

[options]
mode prove
caps: depth 4
budget: depth 4
heat: depth 1

[engines]
~heat300: smtbmc bitwuzla
heat300: smtbmc bitwuzla -- --noincr

[script]
caps: read_slang --top lim_caps_formal -D CAPS_PROOF -I . mbt_ram_sp.v mbt_lim_decay.v mbt_lim_bound.v mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
budget: read_slang --top lim_caps_formal -D BUDGET_PROOF -I . mbt_ram_sp.v mbt_lim_decay.v mbt_lim_bound.v mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
heat_count: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_COUNT -D HEAT_PROOF -D BOUND_K=320 -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
heat_pipe: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_PIPE -D HEAT_PROOF -D BOUND_K=320 -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
heat_state: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_STATE -D HEAT_PROOF -D BOUND_K=320 -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
heat_lemma: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_LEMMA -D HEAT_PROOF -D BOUND_K=320 -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
heat_bound: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_BOUND -D HEAT_PROOF -D BOUND_K=320 -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
heat_test: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_TEST -D HEAT_PROOF -D BOUND_K=320 -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
heat300_count: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_COUNT -D HEAT_PROOF -D FIXED_COEFFICIENTS -D BOUND_K=300 -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
heat300_pipe: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_PIPE -D HEAT_PROOF -D FIXED_COEFFICIENTS -D BOUND_K=300 -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
heat300_state: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_STATE -D HEAT_PROOF -D FIXED_COEFFICIENTS -D BOUND_K=300 -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
heat300_lemma: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_LEMMA -D HEAT_PROOF -D FIXED_COEFFICIENTS -D BOUND_K=300 -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
heat300_bound: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_BOUND -D HEAT_PROOF -D FIXED_COEFFICIENTS -D BOUND_K=300 -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
heat300_round: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_ROUND -D HEAT_PROOF -D FIXED_COEFFICIENTS -D BOUND_K=300 -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
heat300_cap: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_CAP -D HEAT_PROOF -D FIXED_COEFFICIENTS -D BOUND_K=300 -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
heat300_test: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_TEST -D HEAT_PROOF -D FIXED_COEFFICIENTS -D BOUND_K=300 -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
hierarchy -top lim_caps_formal
proc
flatten
caps: cutpoint lim_caps_formal/w:u_lim.mbt_lim_bound_s5
caps: cutpoint lim_caps_formal/w:u_lim.u_hist.mbt_lim_sum
budget: cutpoint lim_caps_formal/w:u_lim.mbt_lim_bound_s5
budget: cutpoint lim_caps_formal/w:u_lim.u_hist.mbt_lim_ref
budget: cutpoint lim_caps_formal/w:u_lim.u_hist.mbt_lim_ref_low
heat: cutpoint lim_caps_formal/w:u_lim.u_hist.mbt_lim_sum
heat: cutpoint lim_caps_formal/w:u_lim.u_hist.mbt_lim_ref
heat: cutpoint lim_caps_formal/w:u_lim.u_hist.mbt_lim_ref_low
heat: cutpoint lim_caps_formal/w:u_lim.u_bound.free_bound
prep -top lim_caps_formal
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
../common/heat_bound_free.sv
../common/heat_proof.svh
../common/spec_history.svh
../common/heat_terms.svh
../common/heat_line.svh
lim_caps_formal.sv
