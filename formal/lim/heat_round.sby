# ============================================================================
# heat_round.sby : rounding and order of the heat products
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
free_mul free bitwuzla
free_dist0 free
free_dist1 free
free_dist2 free
free_dist3 free
free_dist4 free
free_dist5 free
free_dist6 free
free_dist7 free
free_dist8 free
free_dist9 free
free_dist10 free
free_dist11 free
free_dist12 free
free_dist13 free
free_dist14 free
free_dist15 free
free_dist16 free
free_dist17 free
free_dist18 free
free_dist19 free
free_dist20 free
free_dist21 free
free_dist22 free
free_dist23 free
free_order0 free
free_order1 free
free_order2 free
free_order3 free
free_order4 free
free_order5 free
free_order6 free
free_order7 free
free_order8 free
free_order9 free
free_order10 free
free_order11 free
free_order12 free
free_order13 free
free_order14 free
free_order15 free
free_order16 free
free_order17 free
free_order18 free
free_order19 free
free_order20 free
free_order21 free
free_order22 free
free_order23 free
free_split free
free_floor free bitwuzla
free_scale free bitwuzla
free_round free
free_mono free

[options]
mode bmc
depth 1

[engines]
~bitwuzla: smtbmc yices
bitwuzla: smtbmc bitwuzla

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
free_mul: read_slang --top heat_round_formal -D ROUND_STEP=STEP_MUL -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist0: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist1: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+1 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist2: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+2 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist3: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+3 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist4: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+4 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist5: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+5 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist6: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+6 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist7: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+7 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist8: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+8 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist9: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+9 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist10: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+10 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist11: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+11 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist12: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+12 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist13: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+13 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist14: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+14 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist15: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+15 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist16: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+16 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist17: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+17 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist18: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+18 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist19: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+19 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist20: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+20 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist21: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+21 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist22: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+22 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_dist23: read_slang --top heat_round_formal -D ROUND_STEP=STEP_DIST+23 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order0: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order1: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+1 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order2: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+2 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order3: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+3 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order4: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+4 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order5: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+5 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order6: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+6 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order7: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+7 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order8: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+8 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order9: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+9 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order10: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+10 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order11: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+11 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order12: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+12 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order13: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+13 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order14: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+14 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order15: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+15 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order16: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+16 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order17: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+17 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order18: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+18 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order19: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+19 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order20: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+20 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order21: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+21 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order22: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+22 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_order23: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ORDER+23 -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_split: read_slang --top heat_round_formal -D ROUND_STEP=STEP_SPLIT -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_floor: read_slang --top heat_round_formal -D ROUND_STEP=STEP_FLOOR -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_scale: read_slang --top heat_round_formal -D ROUND_STEP=STEP_SCALE -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_round: read_slang --top heat_round_formal -D ROUND_STEP=STEP_ROUND -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
free_mono: read_slang --top heat_round_formal -D ROUND_STEP=STEP_MONO -D HEAT_PROOF -D FREE_COEFFICIENTS -I . heat_round_formal.sv
prep -top heat_round_formal

[files]
../../rtl/include/mbt_defs.vh
../common/heat_proof.svh
../common/heat_terms.svh
heat_round_formal.sv
