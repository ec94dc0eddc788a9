// ============================================================================
// chk_hist_free.sv : unconstrained checker history for the safe proofs
// ============================================================================

// The safe-state proofs read no value of the heat, budget or slew history,
// so those outputs are free in every cycle. The abstraction can only add
// behaviour. The command's power product is formed one cycle after the
// command, as in the checker's own history, because the power verdict of
// the cap cause is taken from it. It is formed in every cycle, which the
// checker reads only after a command.
// The value is left undriven, and the setundef pass of the .sby script makes
// it a free value in every cycle, because read_slang drops the anyseq
// attribute.
module mbt_chk_hist #(
    parameter RING_DEPTH = 16,
    parameter RING_AW    = 4
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        enable,
    input  wire        hist_clear,
    input  wire        heat_init,
    input  wire        cfg_load,
    input  wire [12:0] cfg_nviews,
    input  wire [23:0] cfg_view_period,
    input  wire [ 7:0] cfg_kv,
    input  wire [15:0] cfg_ma_min,
    input  wire [31:0] cfg_kcool,
    input  wire [15:0] cfg_kheat,
    input  wire [ 5:0] cfg_shift,
    input  wire [31:0] cfg_heat_init,
    input  wire [15:0] fallback,
    input  wire        safe,
    input  wire        rec_seen,
    input  wire        fin_valid,
    input  wire [15:0] fin_ma,
    input  wire        cmd_valid,
    input  wire [15:0] cmd_ma,
    output wire [23:0] cmd_power,
    output wire [39:0] cmd_heat,
    output wire [15:0] slew_ref,
    output wire [31:0] window_sum,
    output wire [31:0] heat,
    output wire [31:0] heat_decayed,
    output wire [31:0] heat_snap,
    output wire [15:0] fin_snap
);

  (* anyseq *) reg [15:0] free_ref;
  (* anyseq *) reg [31:0] free_sum;
  (* anyseq *) reg [31:0] free_heat;
  (* anyseq *) reg [31:0] free_decayed;
  (* anyseq *) reg [31:0] free_snap;
  (* anyseq *) reg [15:0] free_fin;
  (* anyseq *) reg [39:0] free_cmd_heat;
  reg [23:0] kv_ma_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kv_ma_s1 <= 24'd0;
    end else begin
      kv_ma_s1 <= {8'd0, cfg_kv} * cmd_ma;
    end
  end

  assign cmd_power    = kv_ma_s1;
  assign cmd_heat     = free_cmd_heat;

  assign slew_ref     = free_ref;
  assign window_sum   = free_sum;
  assign heat         = free_heat;
  assign heat_decayed = free_decayed;
  assign heat_snap    = free_snap;
  assign fin_snap     = free_fin;

endmodule
