# ============================================================================
# fit_sums.sby : exact window sums, 8-view window, 16-entry ring
# ============================================================================

[tasks]
count
leave
reach

[options]
reach: mode cover
reach: depth 56

~reach: mode prove
~reach: depth 12

[engines]
# bitwuzla decides count in a quarter and leave in a twentieth of the time
# that yices takes, and yices is faster on the cover task
reach: smtbmc yices
~reach: smtbmc bitwuzla

[script]
count:  read_slang --top fit_sums_formal -G CHECK=0 -I . mbt_ram_sp.v mbt_sincos_rom.v mbt_sincos.v mbt_fit_sums.v fit_sums_formal.sv
leave:  read_slang --top fit_sums_formal -G CHECK=2 -I . mbt_ram_sp.v mbt_sincos_rom.v mbt_sincos.v mbt_fit_sums.v fit_sums_formal.sv
reach:  read_slang --top fit_sums_formal -G CHECK=0 -I . mbt_ram_sp.v mbt_sincos_rom.v mbt_sincos.v mbt_fit_sums.v fit_sums_formal.sv
prep -top fit_sums_formal
flatten
memory_map
opt -full

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_fit_defs.vh
../../rtl/common/mbt_ram_sp.v
../../rtl/ang/mbt_sincos_rom.v
../../rtl/ang/mbt_sincos.v
../../rtl/fit/mbt_fit_sums.v
fit_sums_formal.sv
