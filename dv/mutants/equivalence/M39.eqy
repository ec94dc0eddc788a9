# ============================================================================
# M39.eqy : stage c1 clear of the checker fail flags
# ============================================================================
# The fault sets every flag before the c1 tests, but c1 overwrites the five
# single-term flags in the same cycle, c2 the budget flag and c4 the heat
# flag, so no stale bit reaches the verdict. The flags of c1 to c3 and the
# valid pipeline stay out of the matched points, so the proof runs through
# them by induction.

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
gold-nomatch mbt_chk_fail_s2
gold-nomatch mbt_chk_fail_s3
gold-nomatch mbt_chk_fail_s4
gold-nomatch mbt_chk_valid_s
gate-nomatch mbt_chk_fail_s2
gate-nomatch mbt_chk_fail_s3
gate-nomatch mbt_chk_fail_s4
gate-nomatch mbt_chk_valid_s

[strategy sby]
use sby
depth 8
engine smtbmc yices
