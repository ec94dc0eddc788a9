# ============================================================================
# M17.eqy : reset value of the exponent integer part in s13
# ============================================================================
# The integer part moves down the pipeline in every cycle and reaches the
# output record only under the valid bit of its record, which is clear for
# the whole latency after reset. The integer-part stages, the shift and sum
# that follow from them, and the valid pipeline, with the multiplier selects
# that are copies of its bits, stay out of the matched points. The output
# partitions need 24 steps of induction because the valid pipeline is 16
# bits long. The FIFO is flattened so that its pop port does not cut the
# valid pipeline, and the exponent table is mapped to logic because xprop
# cannot handle ROM cells.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/common/mbt_fifo.v gold/rtl/mod/mbt_mod_exp2_rom.v gold/rtl/mod/mbt_mod_exp2.v gold/rtl/mod/mbt_mod_window.v gold/rtl/mod/mbt_mod.v
prep -top mbt_mod
setattr -mod -set keep_hierarchy 1 mbt_mod_exp2 mbt_mod_window
flatten
memory_map

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/common/mbt_fifo.v gate/rtl/mod/mbt_mod_exp2_rom.v gate/rtl/mod/mbt_mod_exp2.v gate/rtl/mod/mbt_mod_window.v gate/rtl/mod/mbt_mod.v
prep -top mbt_mod
setattr -mod -set keep_hierarchy 1 mbt_mod_exp2 mbt_mod_window
flatten
memory_map

[match mbt_mod]
gold-nomatch mbt_mod_int_s13
gold-nomatch mbt_mod_int_s14
gold-nomatch mbt_mod_shift_*
gold-nomatch mbt_mod_half
gold-nomatch mbt_mod_sum_s16
gold-nomatch mbt_mod_shifted
gold-nomatch mbt_mod_over
gold-nomatch mbt_mod_ma_req
gold-nomatch mbt_mod_valid_pipe
gold-nomatch mbt_mod_out_fire
gold-nomatch u_fifo.pop
gold-nomatch mbt_mod_use_*
gate-nomatch mbt_mod_int_s13
gate-nomatch mbt_mod_int_s14
gate-nomatch mbt_mod_shift_*
gate-nomatch mbt_mod_half
gate-nomatch mbt_mod_sum_s16
gate-nomatch mbt_mod_shifted
gate-nomatch mbt_mod_over
gate-nomatch mbt_mod_ma_req
gate-nomatch mbt_mod_valid_pipe
gate-nomatch mbt_mod_out_fire
gate-nomatch u_fifo.pop
gate-nomatch mbt_mod_use_*

[strategy sby]
use sby
depth 8
engine smtbmc yices

[strategy deep]
use sby
depth 24
engine smtbmc yices
