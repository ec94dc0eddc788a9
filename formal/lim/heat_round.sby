# ============================================================================
# heat_round.sby : rounding of the heat bound at K = 300
# ============================================================================

[tasks]
mul
dist1
dist2
dist3
dist4
order1
order2
order3
order4
split
floor
scale
round
mono

[options]
mode bmc
depth 1

[engines]
smtbmc yices

[script]
mul: read_slang --top heat_round_formal -D ROUND_STEP=STEP_MUL -D HEAT_PROOF -D FIXED_COEFFICIENTS -I . heat_round_formal.sv
dist1: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST -D HEAT_PROOF -D FIXED_COEFFICIENTS -I . heat_round_formal.sv
dist2: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+1 -D HEAT_PROOF -D FIXED_COEFFICIENTS -I . heat_round_formal.sv
dist3: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+2 -D HEAT_PROOF -D FIXED_COEFFICIENTS -I . heat_round_formal.sv
dist4: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+3 -D HEAT_PROOF -D FIXED_COEFFICIENTS -I . heat_round_formal.sv
order1: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER -D HEAT_PROOF -D FIXED_COEFFICIENTS -I . heat_round_formal.sv
order2: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+1 -D HEAT_PROOF -D FIXED_COEFFICIENTS -I . heat_round_formal.sv
order3: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+2 -D HEAT_PROOF -D FIXED_COEFFICIENTS -I . heat_round_formal.sv
order4: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+3 -D HEAT_PROOF -D FIXED_COEFFICIENTS -I . heat_round_formal.sv
split: read_slang --top heat_round_formal -D ROUND_STEP=STEP_SPLIT -D HEAT_PROOF -D FIXED_COEFFICIENTS -I . heat_round_formal.sv
floor: read_slang --top heat_round_formal -D ROUND_STEP=STEP_FLOOR -D HEAT_PROOF -D FIXED_COEFFICIENTS -I . heat_round_formal.sv
scale: read_slang --top heat_round_formal -D ROUND_STEP=STEP_SCALE -D HEAT_PROOF -D FIXED_COEFFICIENTS -I . heat_round_formal.sv
round: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ROUND -D HEAT_PROOF -D FIXED_COEFFICIENTS -I . heat_round_formal.sv
mono: read_slang --top heat_round_formal -D ROUND_STEP=STEP_MONO -D HEAT_PROOF -D FIXED_COEFFICIENTS -I . heat_round_formal.sv
prep -top heat_round_formal

[files]
../../rtl/include/mbt_defs.vh
../common/heat_proof.svh
heat_round_formal.sv
