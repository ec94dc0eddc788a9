# ============================================================================
# ecg_enable.sby : ECG enable check and ECG lock of the APB rules
# ============================================================================

[tasks]
check
state

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
check: read_slang --top ecg_enable_formal -I . mbt_reg_apb.v ecg_enable_formal.sv
check: hierarchy -top ecg_enable_formal
state: read_slang --top ecg_state_formal -I . mbt_fifo.v mbt_reg_mul.v mbt_reg_div.v mbt_reg_valid.v mbt_reg_evt.v mbt_reg_apb.v mbt_reg_ctl.v mbt_reg_stats.v mbt_reg.v ecg_state_formal.sv
state: hierarchy -top ecg_state_formal
setundef -undriven -anyseq
check: prep -top ecg_enable_formal
state: prep -top ecg_state_formal
flatten
opt -full

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_reg_defs.vh
../../rtl/include/mbt_ecg_defs.vh
../../rtl/common/mbt_fifo.v
../../rtl/reg/mbt_reg_mul.v
../../rtl/reg/mbt_reg_div.v
../../rtl/reg/mbt_reg_valid.v
../../rtl/reg/mbt_reg_evt.v
../../rtl/reg/mbt_reg_apb.v
../../rtl/reg/mbt_reg_ctl.v
../../rtl/reg/mbt_reg_stats.v
../../rtl/reg/mbt_reg.v
ecg_enable_formal.sv
ecg_state_formal.sv
