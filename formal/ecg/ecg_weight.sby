# ============================================================================
# ecg_weight.sby : ECG record weight, queue and record latency
# ============================================================================

[tasks]
bound
queue
queue_cover queue cover

[options]
~cover: mode prove
cover: mode cover
bound: depth 4
queue: depth 4
cover: depth 130

[engines]
smtbmc yices

[script]
bound: read_slang --top ecg_record_formal -I . ecg_rr_free.sv mbt_fifo.v mbt_ecg_phase.v mbt_ecg.v ecg_record_formal.sv
queue: read_slang --top ecg_record_formal -D QUEUE_PROOF -I . ecg_rr_free.sv mbt_fifo.v mbt_ecg_phase.v mbt_ecg.v ecg_record_formal.sv
hierarchy -top ecg_record_formal
setundef -undriven -anyseq
prep -top ecg_record_formal
flatten
memory_map
opt -full

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_ecg_defs.vh
../../rtl/common/mbt_fifo.v
../../rtl/ecg/mbt_ecg_phase.v
../../rtl/ecg/mbt_ecg.v
ecg_rr_free.sv
ecg_record_formal.sv
