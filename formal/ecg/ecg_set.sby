# ============================================================================
# ecg_set.sby : one whole set in use, one set per record
# ============================================================================

[tasks]
phase
set_tol set
set_thr set
set_div set
set_cover set cover

[options]
~cover: mode prove
cover: mode cover
phase: depth 2
set: depth 2
cover: depth 40

[engines]
phase: smtbmc yices
set: smtbmc bitwuzla -- --noincr

[script]
phase: read_slang --top ecg_phase_formal -I . mbt_ecg_phase.v ecg_phase_formal.sv
phase: hierarchy -top ecg_phase_formal
phase: prep -top ecg_phase_formal
phase: select -set live w:u_phase.mbt_ecg_set_recip w:u_phase.mbt_ecg_set_lead w:u_phase.mbt_ecg_timer_a w:u_phase.mbt_ecg_state %u %u %u %a
phase: select -set reached @live %coe* %co1 t:$*dff* %i %co1 w:u_phase.* %i
phase: select -set entry w:u_phase.mbt_ecg_elapsed_s1 w:u_phase.mbt_ecg_recip_s1 w:u_phase.mbt_ecg_lead_s1 w:u_phase.mbt_ecg_gated_s1 %u %u %u
phase: select -assert-count 4 @reached
phase: select -assert-none @reached @entry %d
set_tol: read_slang --top ecg_set_formal -D GROUP_TOL -I . mbt_ecg_set.v ecg_set_formal.sv
set_thr: read_slang --top ecg_set_formal -D GROUP_THR -I . mbt_ecg_set.v ecg_set_formal.sv
set_div: read_slang --top ecg_set_formal -D GROUP_DIV -I . mbt_ecg_set.v ecg_set_formal.sv
set_cover: read_slang --top ecg_set_formal -D GROUP_TOL -D GROUP_THR -D GROUP_DIV -I . mbt_ecg_set.v ecg_set_formal.sv
set: hierarchy -top ecg_set_formal
set: prep -top ecg_set_formal
setundef -undriven -anyseq
flatten
opt -full

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_ecg_defs.vh
../../rtl/ecg/mbt_ecg_phase.v
../../rtl/ecg/mbt_ecg_set.v
ecg_phase_formal.sv
ecg_set_formal.sv
