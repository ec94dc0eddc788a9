# ============================================================================
# fit_terms.sby : each window sum by k-induction, 8-view window
# ============================================================================

[tasks]
c
s
cc
ss
cs
p
pc
ps

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
c: read_slang --top fit_terms_formal -G TERM=1 -I . mbt_ram_sp.v mbt_sincos_rom.v mbt_sincos.v mbt_fit_sums.v fit_terms_formal.sv
s: read_slang --top fit_terms_formal -G TERM=2 -I . mbt_ram_sp.v mbt_sincos_rom.v mbt_sincos.v mbt_fit_sums.v fit_terms_formal.sv
cc: read_slang --top fit_terms_formal -G TERM=3 -I . mbt_ram_sp.v mbt_sincos_rom.v mbt_sincos.v mbt_fit_sums.v fit_terms_formal.sv
ss: read_slang --top fit_terms_formal -G TERM=4 -I . mbt_ram_sp.v mbt_sincos_rom.v mbt_sincos.v mbt_fit_sums.v fit_terms_formal.sv
cs: read_slang --top fit_terms_formal -G TERM=5 -I . mbt_ram_sp.v mbt_sincos_rom.v mbt_sincos.v mbt_fit_sums.v fit_terms_formal.sv
p: read_slang --top fit_terms_formal -G TERM=6 -I . mbt_ram_sp.v mbt_sincos_rom.v mbt_sincos.v mbt_fit_sums.v fit_terms_formal.sv
pc: read_slang --top fit_terms_formal -G TERM=7 -I . mbt_ram_sp.v mbt_sincos_rom.v mbt_sincos.v mbt_fit_sums.v fit_terms_formal.sv
ps: read_slang --top fit_terms_formal -G TERM=8 -I . mbt_ram_sp.v mbt_sincos_rom.v mbt_sincos.v mbt_fit_sums.v fit_terms_formal.sv
hierarchy -top fit_terms_formal
proc
flatten
cutpoint fit_terms_formal/w:u_sums.mbt_fit_ram_rdata
cutpoint fit_terms_formal/w:u_sums.mbt_fit_add_c
cutpoint fit_terms_formal/w:u_sums.mbt_fit_add_s
cutpoint fit_terms_formal/w:u_sums.mbt_fit_add_cc
cutpoint fit_terms_formal/w:u_sums.mbt_fit_add_ss
cutpoint fit_terms_formal/w:u_sums.mbt_fit_add_cs
cutpoint fit_terms_formal/w:u_sums.mbt_fit_add_p
cutpoint fit_terms_formal/w:u_sums.mbt_fit_add_pc
cutpoint fit_terms_formal/w:u_sums.mbt_fit_add_ps
prep -top fit_terms_formal
memory_map
opt_clean

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_fit_defs.vh
../../rtl/common/mbt_ram_sp.v
../../rtl/ang/mbt_sincos_rom.v
../../rtl/ang/mbt_sincos.v
../../rtl/fit/mbt_fit_sums.v
fit_terms_formal.sv
