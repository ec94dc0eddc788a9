# ============================================================================
# rb_trip.sby : readback word to trip decision, bounded wait
# ============================================================================

[tasks]
trip

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top rb_trip_formal -G BOUND=5 -I . mbt_fifo.v ram_sp_free.sv mbt_glk_rbmon.v rb_trip_formal.sv
hierarchy -top rb_trip_formal
setundef -undriven -anyseq
prep -top rb_trip_formal
flatten
opt -full

[files]
../../rtl/include/mbt_defs.vh
../../rtl/include/mbt_glk_defs.vh
../../rtl/common/mbt_fifo.v
../../rtl/glk/mbt_glk_rbmon.v
../lat/ram_sp_free.sv
rb_trip_formal.sv
