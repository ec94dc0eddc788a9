// ============================================================================
// heat_limbs.svh : heat products as the units form them
// ============================================================================

// Reads KV, KHEAT and HEAT_K of the including module, with K = kV x k_heat
// below 2^24.

// limiter, K in 12-bit limbs times the setpoint
function automatic lim_limbs(input [15:0] setpoint);
  reg [27:0] high;
  reg [27:0] low;
  reg [39:0] joined;
  reg [39:0] narrow;
  begin
    high      = {4'd0, HEAT_K[23:12]} * setpoint;
    low       = {4'd0, HEAT_K[11:0]} * setpoint;
    joined    = {high, 12'd0} + {12'd0, low};
    narrow    = HEAT_K[23:0] * {24'd0, setpoint};
    lim_limbs = HEAT_K * {48'd0, setpoint} == {24'd0, joined} && narrow == joined;
  end
endfunction

// checker, kV times the setpoint in 12-bit limbs times k_heat
function automatic chk_limbs(input [15:0] setpoint);
  reg [23:0] kv_product;
  reg [27:0] high;
  reg [27:0] low;
  reg [39:0] joined;
  begin
    kv_product = KV * setpoint;
    high       = {4'd0, kv_product[23:12]} * KHEAT;
    low        = {4'd0, kv_product[11:0]} * KHEAT;
    joined     = {high, 12'd0} + {12'd0, low};
    chk_limbs  = HEAT_K * {48'd0, setpoint} == {24'd0, joined};
  end
endfunction
