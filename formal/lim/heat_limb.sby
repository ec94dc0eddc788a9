# ============================================================================
# heat_limb.sby : heat products from their limbs, free coefficients
# ============================================================================

[tasks]
lim
chk

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla -- --noincr

[script]
lim: read_slang --top heat_limb_formal -D LIM_LIMBS -I . heat_limb_formal.sv
chk: read_slang --top heat_limb_formal -D CHK_LIMBS -I . heat_limb_formal.sv
prep -top heat_limb_formal

[files]
../common/heat_limbs.svh
heat_limb_formal.sv
