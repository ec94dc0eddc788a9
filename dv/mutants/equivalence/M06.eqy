# ============================================================================
# M06.eqy : reset value of the reduce window-full flag
# ============================================================================
# The flag is only read beside a sample in s2, and reset clears that sample,
# so both flag registers stay out of the matched points and the proof runs
# through them by induction.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/red/mbt_red.v
prep -top mbt_red

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/red/mbt_red.v
prep -top mbt_red

[match mbt_red]
gold-nomatch mbt_red_full_s2
gold-nomatch mbt_red_smp_s2
gate-nomatch mbt_red_full_s2
gate-nomatch mbt_red_smp_s2

[strategy sby]
use sby
depth 8
engine smtbmc yices
