# ============================================================================
# M10.eqy : reset value of the mirrored sine position
# ============================================================================
# The register reloads in every cycle, so its reset value is only read in the
# first cycle after reset. Both 0 and all ones then give a base and a step
# of 0, because the table returns 0 above its last entry, so the stage 2
# registers match. The register and its table read stay out of the matched
# points. The table is mapped to logic because xprop cannot handle ROM cells.

[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/ang/mbt_sincos_rom.v gold/rtl/ang/mbt_sincos.v
prep -top mbt_sincos
flatten
memory_map

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/ang/mbt_sincos_rom.v gate/rtl/ang/mbt_sincos.v
prep -top mbt_sincos
flatten
memory_map

[match mbt_sincos]
gold-nomatch mbt_ang_mirror_s1
gold-nomatch u_mirror_rom.*
gold-nomatch mbt_ang_mirror_base
gold-nomatch mbt_ang_mirror_slope
gold-nomatch mbt_ang_mirror_prod
gate-nomatch mbt_ang_mirror_s1
gate-nomatch u_mirror_rom.*
gate-nomatch mbt_ang_mirror_base
gate-nomatch mbt_ang_mirror_slope
gate-nomatch mbt_ang_mirror_prod

[strategy sby]
use sby
depth 8
engine smtbmc yices
