# ============================================================================
# M21.eqy : reset value of the checker fail flags
# ============================================================================
# The flags load in the cycle before every verdict and the valid pipeline is
# clear after reset, so their reset value is never read. The verdict signals
# are kept out of the matched points along with the flags and the valid
# pipeline, so the proof runs through them by induction. The safe-state block
# is flattened because its input port would otherwise cut the verdict.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/common/mbt_ram_sp.v gold/rtl/chk/mbt_chk_bound.v gold/rtl/chk/mbt_chk_decay.v gold/rtl/chk/mbt_chk_hist.v gold/rtl/chk/mbt_chk_safe.v gold/rtl/chk/mbt_chk.v
prep -top mbt_chk
setattr -mod -set keep_hierarchy 1 mbt_ram_sp mbt_chk_bound mbt_chk_decay mbt_chk_hist
flatten

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/common/mbt_ram_sp.v gate/rtl/chk/mbt_chk_bound.v gate/rtl/chk/mbt_chk_decay.v gate/rtl/chk/mbt_chk_hist.v gate/rtl/chk/mbt_chk_safe.v gate/rtl/chk/mbt_chk.v
prep -top mbt_chk
setattr -mod -set keep_hierarchy 1 mbt_ram_sp mbt_chk_bound mbt_chk_decay mbt_chk_hist
flatten

[match mbt_chk]
gold-nomatch mbt_chk_fail_s5
gold-nomatch mbt_chk_valid_s
gold-nomatch mbt_chk_verdict_valid
gold-nomatch mbt_chk_failed
gold-nomatch u_safe.mbt_chk_failed
gate-nomatch mbt_chk_fail_s5
gate-nomatch mbt_chk_valid_s
gate-nomatch mbt_chk_verdict_valid
gate-nomatch mbt_chk_failed
gate-nomatch u_safe.mbt_chk_failed

[strategy sby]
use sby
depth 8
engine smtbmc yices
