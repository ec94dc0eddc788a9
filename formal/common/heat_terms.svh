// ============================================================================
// heat_terms.svh : heat of a setpoint, its rounding and order
// ============================================================================

// Reads HEAT_K and SHIFT of the including module, constants in the heat
// harnesses and free inputs in the free tasks of heat_round.sby.

function automatic [39:0] added(input [15:0] setpoint);
  reg [63:0] product;
  begin
    product = (HEAT_K * {48'd0, setpoint}) >> SHIFT;
    added   = product[39:0];
  end
endfunction

// rounding of the heat bound, proved by heat_round.sby
function automatic rounds(input [15:0] cap, input [15:0] fin, input [31:0] room);
  reg [63:0] room_scaled;
  begin
    room_scaled = {32'd0, room} << SHIFT;
    rounds = HEAT_K * ({48'd0, cap} + {48'd0, fin}) > room_scaled ||
        added(cap) + added(fin) <= {8'd0, room};
  end
endfunction

// heat of a setpoint rises with the setpoint, proved as rounds is
function automatic monotone(input [15:0] low, input [15:0] high);
  monotone = low > high || added(low) <= added(high);
endfunction
