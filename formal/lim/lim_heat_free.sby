# ============================================================================
# lim_heat_free.sby : limiter heat invariants, free heat coefficients
# ============================================================================

[tasks]
count
pipe
state
lemma
bound
round
cap
test

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla -- --noincr

[script]
count: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_COUNT -D HEAT_PROOF -D FREE_COEFFICIENTS -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
pipe: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_PIPE -D HEAT_PROOF -D FREE_COEFFICIENTS -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
state: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_STATE -D HEAT_PROOF -D FREE_COEFFICIENTS -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
lemma: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_LEMMA -D HEAT_PROOF -D FREE_COEFFICIENTS -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
bound: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_BOUND -D HEAT_PROOF -D FREE_COEFFICIENTS -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
round: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_ROUND -D HEAT_PROOF -D FREE_COEFFICIENTS -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
cap: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_CAP -D HEAT_PROOF -D FREE_COEFFICIENTS -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
test: read_slang --top lim_caps_formal -D HEAT_GROUP=HEAT_TEST -D HEAT_PROOF -D FREE_COEFFICIENTS -D HEAT_BOUND_MODULE=mbt_lim_bound -I . mbt_ram_sp.v mbt_lim_decay.v heat_bound_free.sv mbt_lim_hist.v mbt_lim.v lim_caps_formal.sv
hierarchy -top lim_caps_formal
proc
flatten
cutpoint lim_caps_formal/w:u_lim.u_hist.mbt_lim_sum
cutpoint lim_caps_formal/w:u_lim.u_hist.mbt_lim_ref
cutpoint lim_caps_formal/w:u_lim.u_hist.mbt_lim_ref_low
cutpoint lim_caps_formal/w:u_lim.u_bound.free_bound
setundef -undriven -anyconst lim_caps_formal/w:KV lim_caps_formal/w:KHEAT lim_caps_formal/w:SHIFT lim_caps_formal/w:RECIP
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
../common/heat_limbs.svh
../common/heat_line.svh
lim_caps_formal.sv
