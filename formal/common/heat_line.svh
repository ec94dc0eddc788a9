// ============================================================================
// heat_line.svh : heat test of the cap on delay lines
// ============================================================================

// Included by lim_caps_formal.sv and chk_formal.sv unless the coefficients
// are those of K = 320. The solver carries no heat product with these
// coefficients across a register of the unit, so the heat test of the cap
// is formed once, at the first register, and then travels on plain delay
// lines with the cap, decay(H) and the limit it was formed from. The
// including harness gives LINE_LAT, LINE_TIED (the last age at which the
// unit still holds the cap), cap_unit, line_valid and line_ma.

localparam LINE_SLOTS = LINE_LAT - 2;

reg  [LINE_SLOTS*16-1:0] cap_line;
reg  [LINE_SLOTS*32-1:0] decayed_line;
reg  [LINE_SLOTS*32-1:0] limit_line;

always @(posedge clk) begin
  cap_line     <= {cap_line[(LINE_SLOTS-1)*16-1:0], cap_d1};
  decayed_line <= {decayed_line[(LINE_SLOTS-1)*32-1:0], heat_decayed};
  limit_line   <= {limit_line[(LINE_SLOTS-1)*32-1:0], heat_limit};
end

wire [ 4:0] slot         = age - 5'd3;
wire [15:0] cap_slot     = cap_line[slot*16+:16];
wire [31:0] decayed_slot = decayed_line[slot*32+:32];
wire [31:0] limit_slot   = limit_line[slot*32+:32];

always @(*) begin
  if (!first_cycle) begin
    if (age == 5'd2) begin
      assume (rounds(cap_d1, fsnap_model, headroom));
      `HEAT_CHECK(HEAT_ROUND, cap_d1 == 16'd0 || added(cap_d1) + added(fsnap_model) <= {8'd0, headroom})
      `HEAT_CHECK(HEAT_ROUND, cap_d1 == 16'd0 || {8'd0, heat_decayed} + added(cap_d1) <= {8'd0, heat_limit})
    end
    if (age >= 5'd3 && age <= LINE_LAT) begin
      if (age <= LINE_TIED) `HEAT_CHECK(HEAT_ROUND, cap_slot == cap_unit)
      `HEAT_CHECK(HEAT_ROUND, decayed_slot == heat_decayed)
      `HEAT_CHECK(HEAT_ROUND, limit_slot == heat_limit)
      `HEAT_CHECK(HEAT_CAP, cap_slot == 16'd0 || {8'd0, decayed_slot} + added(cap_slot) <= {8'd0, limit_slot})
    end
    if (post && line_valid) begin
      assume (monotone(line_ma, cap_slot));
      assume (monotone(line_ma, ma_min));
    end
  end
end
