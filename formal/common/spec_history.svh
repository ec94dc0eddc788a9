// ============================================================================
// spec_history.svh : final setpoint history of the specification
// ============================================================================

// Included in the module body of lim_caps_formal.sv and chk_formal.sv,
// after heat_proof.svh. The including harness declares clk, rst_n,
// second_cycle, load, safe, the register set and the final setpoint
// (fin_valid, fin_ma).

// recent[0] is the newest final setpoint. A clear fills the window with
// min, which counts every slot not written since as min. prefix holds the
// sums of the newest k entries for k = 1 to N - 1, so that each step of
// the induction is one addition. The solver cannot reassociate a sum of
// N - 1 shifted terms.
reg  [SLOTS*16-1:0] recent;
reg  [        15:0] ref_model;
reg  [        31:0] heat_model;
reg  [        31:0] heat_before;
reg  [        31:0] snap_model;
reg  [        15:0] fsnap_model;
wire [        31:0] window_sum;
integer             j;

wire [15:0] fin_low = (fin_ma < fallback) ? fin_ma : fallback;
wire [15:0] ref_low = (ref_model < fallback) ? ref_model : fallback;

// reference read in a cycle, lowered to the fallback in a safe cycle
wire [15:0] ref_read = safe ? ref_low : ref_model;
wire [40:0] heat_next = {9'd0, decay(heat_model)} + {1'b0, added(fin_ma)};

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    ref_model   <= 16'd0;
    heat_model  <= 32'd0;
    heat_before <= 32'd0;
    snap_model  <= 32'd0;
    fsnap_model <= 16'd0;
  end else begin
    if (load) ref_model <= ma_min;
    else if (fin_valid) ref_model <= safe ? fin_low : fin_ma;
    else if (safe) ref_model <= ref_low;

    if (second_cycle) begin
      heat_model  <= heat_init;
      heat_before <= heat_init;
      snap_model  <= heat_init;
      fsnap_model <= 16'd0;
    end else if (fin_valid) begin
      heat_model  <= (|heat_next[40:32]) ? 32'hFFFF_FFFF : heat_next[31:0];
      heat_before <= heat_model;
      snap_model  <= decay(decay(heat_model));
      fsnap_model <= fin_ma;
    end
  end
end

reg [SLOTS*32-1:0] prefix;
integer            k;
integer            n;

assign window_sum = prefix[(SLOTS-1)*32+:32];

always @(posedge clk) begin
  if (load) begin
    recent <= {SLOTS{ma_min}};
    for (k = 1; k <= SLOTS; k = k + 1) prefix[(k-1)*32+:32] <= {16'd0, ma_min} * k;
  end else if (fin_valid) begin
    recent <= {recent[(SLOTS-1)*16-1:0], fin_ma};
    prefix[31:0] <= {16'd0, fin_ma};
    for (k = 2; k <= SLOTS; k = k + 1) begin
      prefix[(k-1)*32+:32] <= prefix[(k-2)*32+:32] + {16'd0, fin_ma};
    end
  end
end
