# ============================================================================
# M23.eqy : reset value of the checker fall difference
# ============================================================================
# The difference loads with every input record and is read one cycle later
# under the first valid bit, so its reset value is never read. It stays out
# of the matched points with the valid pipeline.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/common/mbt_ram_sp.v gold/rtl/chk/mbt_chk_bound.v gold/rtl/chk/mbt_chk_decay.v gold/rtl/chk/mbt_chk_hist.v gold/rtl/chk/mbt_chk_safe.v gold/rtl/chk/mbt_chk.v
prep -top mbt_chk

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/common/mbt_ram_sp.v gate/rtl/chk/mbt_chk_bound.v gate/rtl/chk/mbt_chk_decay.v gate/rtl/chk/mbt_chk_hist.v gate/rtl/chk/mbt_chk_safe.v gate/rtl/chk/mbt_chk.v
prep -top mbt_chk

[match mbt_chk]
gold-nomatch mbt_chk_fall_s1
gold-nomatch mbt_chk_valid_s
gate-nomatch mbt_chk_fall_s1
gate-nomatch mbt_chk_valid_s

[strategy sby]
use sby
depth 8
engine smtbmc yices
