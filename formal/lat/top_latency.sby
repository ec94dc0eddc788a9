# ============================================================================
# top_latency.sby : last sample to first byte and heat, mbt_top
# ============================================================================

[tasks]
bound
bound_min
bound_min_ecg
bound_cover         bound cover
bound_min_cover     bound_min cover
bound_min_ecg_cover bound_min_ecg cover

[options]
~cover: mode prove
cover: mode cover
~cover: depth 4
cover: depth 155

[engines]
smtbmc yices

[script]
bound: read_slang --top top_latency_formal -G OPTION_ON=1 -G ECG_ON=1 -G FIRST_BYTE_LAT=104 -G HEAT_LAT=80 -I . fixed_latency.sv reg_contract.sv ing_model.sv ing_contract.sv log_contract.sv red_contract.sv ang_contract.sv zrf_contract.sv fit_contract.sv ecg_contract.sv mod_contract.sv lim_contract.sv chk_contract.sv glk_contract.sv mbt_rst_sync.v mbt_fifo.v mbt_view_join.v mbt_top.v top_latency_formal.sv
bound_min: read_slang --top top_latency_formal -G OPTION_ON=0 -G ECG_ON=0 -G FIRST_BYTE_LAT=101 -G HEAT_LAT=77 -I . fixed_latency.sv reg_contract.sv ing_model.sv ing_contract.sv log_contract.sv red_contract.sv ang_contract.sv zrf_contract.sv fit_contract.sv ecg_contract.sv mod_contract.sv lim_contract.sv chk_contract.sv glk_contract.sv mbt_rst_sync.v mbt_fifo.v mbt_view_join.v mbt_top.v top_latency_formal.sv
bound_min_ecg: read_slang --top top_latency_formal -G OPTION_ON=0 -G ECG_ON=1 -G FIRST_BYTE_LAT=101 -G HEAT_LAT=77 -I . fixed_latency.sv reg_contract.sv ing_model.sv ing_contract.sv log_contract.sv red_contract.sv ang_contract.sv zrf_contract.sv fit_contract.sv ecg_contract.sv mod_contract.sv lim_contract.sv chk_contract.sv glk_contract.sv mbt_rst_sync.v mbt_fifo.v mbt_view_join.v mbt_top.v top_latency_formal.sv
hierarchy -top top_latency_formal
setundef -undriven -anyseq
prep -top top_latency_formal
flatten
memory_map
opt -full

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_reg_defs.vh
../../rtl/include/mbt_ing_defs.vh
../../rtl/include/mbt_log_defs.vh
../../rtl/include/mbt_red_defs.vh
../../rtl/include/mbt_ang_defs.vh
../../rtl/include/mbt_zrf_defs.vh
../../rtl/include/mbt_fit_defs.vh
../../rtl/include/mbt_mod_defs.vh
../../rtl/include/mbt_lim_defs.vh
../../rtl/include/mbt_chk_defs.vh
../../rtl/include/mbt_glk_defs.vh
../../rtl/include/mbt_ecg_defs.vh
../../rtl/common/mbt_rst_sync.v
../../rtl/common/mbt_fifo.v
../../rtl/common/mbt_view_join.v
../../rtl/top/mbt_top.v
contract/fixed_latency.sv
contract/reg_contract.sv
ing_model.sv
contract/ing_contract.sv
contract/log_contract.sv
contract/red_contract.sv
contract/ang_contract.sv
contract/zrf_contract.sv
contract/fit_contract.sv
contract/ecg_contract.sv
contract/mod_contract.sv
contract/lim_contract.sv
contract/chk_contract.sv
contract/glk_contract.sv
top_latency_formal.sv
