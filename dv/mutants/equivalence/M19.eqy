# ============================================================================
# M19.eqy : reset value of the full product of the heat bound
# ============================================================================
# The product reloads in every cycle, and so does the bound formed from it.
# The limiter takes the bound into its heat cap only under the valid bit of
# s4, which is clear for the whole latency after reset. The product, the
# bound and the valid pipeline stay out of the matched points, so the proof
# runs through them by induction. The budget ring is cut to 16 entries,
# because its depth does not reach the bound logic and 8,192 words mapped to
# logic would swamp the solver.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/common/mbt_ram_sp.v gold/rtl/lim/mbt_lim_decay.v gold/rtl/lim/mbt_lim_bound.v gold/rtl/lim/mbt_lim_hist.v gold/rtl/lim/mbt_lim.v
chparam -set RING_DEPTH 16 -set RING_AW 4 mbt_lim
prep -top mbt_lim
flatten
memory_map

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/common/mbt_ram_sp.v gate/rtl/lim/mbt_lim_decay.v gate/rtl/lim/mbt_lim_bound.v gate/rtl/lim/mbt_lim_hist.v gate/rtl/lim/mbt_lim.v
chparam -set RING_DEPTH 16 -set RING_AW 4 mbt_lim
prep -top mbt_lim
flatten
memory_map

[match mbt_lim]
gold-nomatch u_bound.mbt_lim_prod_s4
gold-nomatch u_bound.mbt_lim_bound_s5
gold-nomatch u_bound.mbt_lim_scaled_s4
gold-nomatch u_bound.mbt_lim_over_s4
gold-nomatch mbt_lim_bound_s5
gold-nomatch mbt_lim_heat_rest
gold-nomatch mbt_lim_valid_s
gate-nomatch u_bound.mbt_lim_prod_s4
gate-nomatch u_bound.mbt_lim_bound_s5
gate-nomatch u_bound.mbt_lim_scaled_s4
gate-nomatch u_bound.mbt_lim_over_s4
gate-nomatch mbt_lim_bound_s5
gate-nomatch mbt_lim_heat_rest
gate-nomatch mbt_lim_valid_s

[strategy sby]
use sby
depth 16
engine smtbmc yices
