# ============================================================================
# M36.eqy : reset value of one limb product of the checker's heat bound
# ============================================================================
# The limb product reloads in every cycle, and so do the row sum, the full
# product and the scaled bound that follow it. The checker takes the bound
# into its safe setpoint, and so into the final setpoint and the record, only
# under the verdict valid of c5, which is clear for the whole latency after
# reset. That chain and the valid pipeline stay out of the matched points, so
# the proof runs through them by induction. The limb products are named
# wires, so the multipliers stay outside the partitions.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/common/mbt_ram_sp.v gold/rtl/chk/mbt_chk_bound.v gold/rtl/chk/mbt_chk_decay.v gold/rtl/chk/mbt_chk_hist.v gold/rtl/chk/mbt_chk_safe.v gold/rtl/chk/mbt_chk.v
prep -top mbt_chk
setattr -mod -set keep_hierarchy 1 mbt_ram_sp mbt_chk_decay mbt_chk_hist
flatten

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/common/mbt_ram_sp.v gate/rtl/chk/mbt_chk_bound.v gate/rtl/chk/mbt_chk_decay.v gate/rtl/chk/mbt_chk_hist.v gate/rtl/chk/mbt_chk_safe.v gate/rtl/chk/mbt_chk.v
prep -top mbt_chk
setattr -mod -set keep_hierarchy 1 mbt_ram_sp mbt_chk_decay mbt_chk_hist
flatten

[match mbt_chk]
gold-nomatch u_bound.part_11_s1
gold-nomatch u_bound.row_1_s2
gold-nomatch u_bound.prod_s3
gold-nomatch u_bound.scaled
gold-nomatch u_bound.over
gold-nomatch u_bound.bound
gold-nomatch mbt_chk_bound_s5
gold-nomatch mbt_chk_heat_rest
gold-nomatch mbt_chk_heat_cap
gold-nomatch mbt_chk_safe_top
gold-nomatch mbt_chk_safe_ma
gold-nomatch mbt_chk_final
gold-nomatch mbt_chk_valid_s
gold-nomatch mbt_chk_verdict_valid
gate-nomatch u_bound.part_11_s1
gate-nomatch u_bound.row_1_s2
gate-nomatch u_bound.prod_s3
gate-nomatch u_bound.scaled
gate-nomatch u_bound.over
gate-nomatch u_bound.bound
gate-nomatch mbt_chk_bound_s5
gate-nomatch mbt_chk_heat_rest
gate-nomatch mbt_chk_heat_cap
gate-nomatch mbt_chk_safe_top
gate-nomatch mbt_chk_safe_ma
gate-nomatch mbt_chk_final
gate-nomatch mbt_chk_valid_s
gate-nomatch mbt_chk_verdict_valid

[strategy sby]
use sby
depth 10
engine smtbmc yices
