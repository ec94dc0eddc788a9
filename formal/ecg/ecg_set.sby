# ============================================================================
# ecg_set.sby : one whole set in use, one set per record
# ============================================================================

[tasks]
phase

[options]
mode prove
phase: depth 2

[engines]
smtbmc yices

[script]
phase: read_slang --top ecg_phase_formal -I . mbt_ecg_phase.v ecg_phase_formal.sv
phase: hierarchy -top ecg_phase_formal
phase: prep -top ecg_phase_formal
phase: select -set live w:u_phase.mbt_ecg_set_recip w:u_phase.mbt_ecg_set_lead w:u_phase.mbt_ecg_timer_a w:u_phase.mbt_ecg_state %u %u %u %a
phase: select -set reached @live %coe* %co1 t:$*dff* %i %co1 w:u_phase.* %i
phase: select -set entry w:u_phase.mbt_ecg_elapsed_s1 w:u_phase.mbt_ecg_recip_s1 w:u_phase.mbt_ecg_lead_s1 w:u_phase.mbt_ecg_gated_s1 %u %u %u
phase: select -assert-count 4 @reached
phase: select -assert-none @reached @entry %d
setundef -undriven -anyseq
flatten
opt -full

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_ecg_defs.vh
../../rtl/ecg/mbt_ecg_phase.v
ecg_phase_formal.sv
