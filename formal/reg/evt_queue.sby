# ============================================================================
# evt_queue.sby : event queues of the register unit, checker events kept
# ============================================================================

[tasks]
drops
drops_min

[options]
mode prove
drops: depth 28
drops_min: depth 24

[engines]
smtbmc yices

[script]
drops: read_slang --top evt_queue_formal -I . mbt_fifo.v mbt_reg_evt.v evt_queue_formal.sv
drops_min: read_slang --top evt_queue_formal -I . -D NO_ECG mbt_fifo.v mbt_reg_evt.v evt_queue_formal.sv
hierarchy -top evt_queue_formal
setundef -undriven -anyseq
prep -top evt_queue_formal
flatten
opt -full

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_reg_defs.vh
../../rtl/common/mbt_fifo.v
../../rtl/reg/mbt_reg_evt.v
evt_queue_formal.sv
