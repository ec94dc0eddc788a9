# ============================================================================
# ecg_rr.sby : ECG trigger, refractory time and SUSPENDED rules
# ============================================================================

[tasks]
refract
suspend
suspend_cover suspend cover

[options]
~cover: mode prove
cover: mode cover
refract: depth 2
suspend: depth 2
cover: depth 80

[engines]
smtbmc yices

[script]
refract: read_slang --top ecg_rr_formal -I . mbt_sync.v mbt_ecg_trig.v mbt_ecg_rr.v ecg_rr_formal.sv
suspend: read_slang --top ecg_rr_formal -D SUSPEND_PROOF -I . mbt_sync.v mbt_ecg_trig.v mbt_ecg_rr.v ecg_rr_formal.sv
hierarchy -top ecg_rr_formal
setundef -undriven -anyseq
prep -top ecg_rr_formal
flatten
opt -full

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_ecg_defs.vh
../../rtl/common/mbt_sync.v
../../rtl/ecg/mbt_ecg_trig.v
../../rtl/ecg/mbt_ecg_rr.v
ecg_rr_formal.sv
