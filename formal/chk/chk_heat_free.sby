# ============================================================================
# chk_heat_free.sby : checker heat invariants, free heat coefficients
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
count: read_slang --top chk_formal -D HEAT_GROUP=HEAT_COUNT -D HEAT_PROOF -D FREE_COEFFICIENTS -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
pipe: read_slang --top chk_formal -D HEAT_GROUP=HEAT_PIPE -D HEAT_PROOF -D FREE_COEFFICIENTS -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
state: read_slang --top chk_formal -D HEAT_GROUP=HEAT_STATE -D HEAT_PROOF -D FREE_COEFFICIENTS -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
lemma: read_slang --top chk_formal -D HEAT_GROUP=HEAT_LEMMA -D HEAT_PROOF -D FREE_COEFFICIENTS -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
bound: read_slang --top chk_formal -D HEAT_GROUP=HEAT_BOUND -D HEAT_PROOF -D FREE_COEFFICIENTS -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
round: read_slang --top chk_formal -D HEAT_GROUP=HEAT_ROUND -D HEAT_PROOF -D FREE_COEFFICIENTS -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
cap: read_slang --top chk_formal -D HEAT_GROUP=HEAT_CAP -D HEAT_PROOF -D FREE_COEFFICIENTS -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
test: read_slang --top chk_formal -D HEAT_GROUP=HEAT_TEST -D HEAT_PROOF -D FREE_COEFFICIENTS -D HEAT_BOUND_MODULE=mbt_chk_bound -D HEAT_BOUND_CHK -I . mbt_ram_sp.v heat_bound_free.sv mbt_chk_decay.v mbt_chk_hist.v mbt_chk_safe.v mbt_chk.v chk_formal.sv
hierarchy -top chk_formal
proc
flatten
cutpoint chk_formal/w:u_chk.u_bound.free_bound
cutpoint chk_formal/w:u_chk.u_hist.mbt_chk_sum
cutpoint chk_formal/w:u_chk.u_hist.mbt_chk_ref
setundef -undriven -anyconst chk_formal/w:KV chk_formal/w:KHEAT chk_formal/w:SHIFT chk_formal/w:RECIP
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
../common/heat_limbs.svh
../common/heat_line.svh
chk_formal.sv
