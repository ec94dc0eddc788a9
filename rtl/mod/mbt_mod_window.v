// ============================================================================
// mbt_mod_window.v : organ-dose window weight
// ============================================================================

module mbt_mod_window (
    clk,
    rst_n,
    mbt_mod_win_angle,
    mbt_mod_win_start,
    mbt_mod_win_width,
    mbt_mod_win_ramp,
    mbt_mod_win_depth,
    mbt_mod_win_weight
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_mod_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [MBT_ANGLE_W-1:0] mbt_mod_win_angle;
  input wire [MBT_ANGLE_W-1:0] mbt_mod_win_start;
  input wire [MBT_ANGLE_W-1:0] mbt_mod_win_width;
  input wire [MBT_ANGLE_W-1:0] mbt_mod_win_ramp;
  input wire [MBT_Q15_W-1:0] mbt_mod_win_depth;
  output reg [MBT_Q15_W-1:0] mbt_mod_win_weight;

  localparam QUOT_W = 15;
  localparam STAGES = 7;  // two quotient bits each, the last bit follows
  localparam [MBT_Q15_W-1:0] ONE = MBT_Q15_ONE;
  localparam DROP_W = 2 * MBT_Q15_W;
  localparam [DROP_W-1:0] DROP_HALF = 32'h0000_4000;

  // --------------------------------------------------------------------------
  // Stages 1 to 3: position, edge distance, ramp test
  // --------------------------------------------------------------------------
  wire [MBT_ANGLE_W-1:0] mbt_mod_win_back;
  reg  [MBT_ANGLE_W-1:0] mbt_mod_win_pos_s1;
  reg                    mbt_mod_win_inside_s2;
  reg  [MBT_ANGLE_W-1:0] mbt_mod_win_edge_s2;
  reg                    mbt_mod_win_inside_s3;
  reg                    mbt_mod_win_full_s3;
  reg  [MBT_ANGLE_W-1:0] mbt_mod_win_rem_s3;

  assign mbt_mod_win_back = mbt_mod_win_width - mbt_mod_win_pos_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_win_pos_s1    <= {MBT_ANGLE_W{1'b0}};
      mbt_mod_win_inside_s2 <= 1'b0;
      mbt_mod_win_edge_s2   <= {MBT_ANGLE_W{1'b0}};
      mbt_mod_win_inside_s3 <= 1'b0;
      mbt_mod_win_full_s3   <= 1'b0;
      mbt_mod_win_rem_s3    <= {MBT_ANGLE_W{1'b0}};
    end else begin
      mbt_mod_win_pos_s1 <= mbt_mod_win_angle - mbt_mod_win_start;
      mbt_mod_win_inside_s2 <= mbt_mod_win_pos_s1 < mbt_mod_win_width;
      mbt_mod_win_edge_s2   <= (mbt_mod_win_back < mbt_mod_win_pos_s1) ? mbt_mod_win_back :
          mbt_mod_win_pos_s1;
      mbt_mod_win_inside_s3 <= mbt_mod_win_inside_s2;
      mbt_mod_win_full_s3 <= mbt_mod_win_edge_s2 >= mbt_mod_win_ramp;
      mbt_mod_win_rem_s3    <= (mbt_mod_win_edge_s2 >= mbt_mod_win_ramp) ? {MBT_ANGLE_W{1'b0}} :
          mbt_mod_win_edge_s2;
    end
  end

  // --------------------------------------------------------------------------
  // Stages 4 to 11: restoring division, edge * 2^15 / ramp
  // --------------------------------------------------------------------------
  // Each stage holds a remainder below the ramp width, so no step can leave
  // 20 bits.
  function [MBT_ANGLE_W:0] div_step;
    input [MBT_ANGLE_W-1:0] rem;
    input [MBT_ANGLE_W-1:0] den;
    reg [MBT_ANGLE_W:0] trial;
    begin
      trial = {rem, 1'b0};
      if (trial >= {1'b0, den}) begin
        div_step = {1'b1, trial[MBT_ANGLE_W-1:0] - den};
      end else begin
        div_step = {1'b0, trial[MBT_ANGLE_W-1:0]};
      end
    end
  endfunction

  wire [MBT_ANGLE_W-1:0] mbt_mod_win_rem_in   [0:STAGES];
  wire [     QUOT_W-1:0] mbt_mod_win_quot_in  [0:STAGES];
  wire                   mbt_mod_win_inside_in[0:STAGES];
  wire                   mbt_mod_win_full_in  [0:STAGES];

  assign mbt_mod_win_rem_in[0]    = mbt_mod_win_rem_s3;
  assign mbt_mod_win_quot_in[0]   = {QUOT_W{1'b0}};
  assign mbt_mod_win_inside_in[0] = mbt_mod_win_inside_s3;
  assign mbt_mod_win_full_in[0]   = mbt_mod_win_full_s3;

  genvar k;
  generate
    for (k = 0; k < STAGES; k = k + 1) begin : g_div
      wire [  MBT_ANGLE_W:0] mbt_mod_win_first;
      wire [  MBT_ANGLE_W:0] mbt_mod_win_second;
      reg  [MBT_ANGLE_W-1:0] mbt_mod_win_rem_q;
      reg  [     QUOT_W-1:0] mbt_mod_win_quot_q;
      reg                    mbt_mod_win_inside_q;
      reg                    mbt_mod_win_full_q;

      assign mbt_mod_win_first  = div_step(mbt_mod_win_rem_in[k], mbt_mod_win_ramp);
      assign mbt_mod_win_second = div_step(mbt_mod_win_first[MBT_ANGLE_W-1:0], mbt_mod_win_ramp);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mbt_mod_win_rem_q    <= {MBT_ANGLE_W{1'b0}};
          mbt_mod_win_quot_q   <= {QUOT_W{1'b0}};
          mbt_mod_win_inside_q <= 1'b0;
          mbt_mod_win_full_q   <= 1'b0;
        end else begin
          mbt_mod_win_rem_q <= mbt_mod_win_second[MBT_ANGLE_W-1:0];
          mbt_mod_win_quot_q <= {
            mbt_mod_win_quot_in[k][QUOT_W-3:0],
            mbt_mod_win_first[MBT_ANGLE_W],
            mbt_mod_win_second[MBT_ANGLE_W]
          };
          mbt_mod_win_inside_q <= mbt_mod_win_inside_in[k];
          mbt_mod_win_full_q <= mbt_mod_win_full_in[k];
        end
      end

      assign mbt_mod_win_rem_in[k+1]    = mbt_mod_win_rem_q;
      assign mbt_mod_win_quot_in[k+1]   = mbt_mod_win_quot_q;
      assign mbt_mod_win_inside_in[k+1] = mbt_mod_win_inside_q;
      assign mbt_mod_win_full_in[k+1]   = mbt_mod_win_full_q;
    end
  endgenerate

  // Quotient bits above 13 shift out of the last stages unused, because the
  // ramp test already covers a quotient of 2^15.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MBT_ANGLE_W:0] mbt_mod_win_last;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [MBT_Q15_W-1:0] mbt_mod_win_frac_s11;
  reg                  mbt_mod_win_inside_s11;

  assign mbt_mod_win_last = div_step(mbt_mod_win_rem_in[STAGES], mbt_mod_win_ramp);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_win_frac_s11   <= {MBT_Q15_W{1'b0}};
      mbt_mod_win_inside_s11 <= 1'b0;
    end else begin
      mbt_mod_win_frac_s11 <= mbt_mod_win_full_in[STAGES] ? ONE :
          {1'b0, mbt_mod_win_quot_in[STAGES][QUOT_W-2:0], mbt_mod_win_last[MBT_ANGLE_W]};
      mbt_mod_win_inside_s11 <= mbt_mod_win_inside_in[STAGES];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 12: weight
  // --------------------------------------------------------------------------
  // Only bits 30:15 of the rounded drop are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DROP_W-1:0] mbt_mod_win_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mbt_mod_win_drop = mbt_mod_win_depth * mbt_mod_win_frac_s11 + DROP_HALF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_mod_win_weight <= ONE;
    end else if (mbt_mod_win_inside_s11) begin
      mbt_mod_win_weight <= ONE - mbt_mod_win_drop[MBT_Q15_W+14:15];
    end else begin
      mbt_mod_win_weight <= ONE;
    end
  end

endmodule
