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
    input  wire        mbt_reg_enable,
    input  wire        mbt_reg_hist_clear,
    input  wire        mbt_reg_heat_init,
    input  wire        mbt_reg_cfg_load,
    input  wire [12:0] mbt_reg_cfg_nviews,
    input  wire [23:0] mbt_reg_cfg_view_period,
    input  wire [ 7:0] mbt_reg_cfg_kv,
    input  wire [15:0] mbt_reg_cfg_ma_min,
    input  wire [31:0] mbt_reg_cfg_heat_kcool,
    input  wire [15:0] mbt_reg_cfg_heat_kheat,
    input  wire [ 5:0] mbt_reg_cfg_heat_shift,
    input  wire [31:0] mbt_reg_cfg_heat_init,
    input  wire [15:0] mbt_chk_act_fallback,
    input  wire        mbt_chk_safe,
    input  wire        mbt_mod_rec_valid,
    input  wire        mbt_chk_fin_valid,
    input  wire [15:0] mbt_chk_fin_ma,
    input  wire        mbt_lim_rec_valid,
    input  wire [15:0] mbt_chk_cmd,
    output wire [23:0] mbt_chk_power_s1,
    output wire [39:0] mbt_chk_cmd_heat_s3,
    output wire [15:0] mbt_chk_ref,
    output wire [31:0] mbt_chk_sum,
    output wire [31:0] mbt_chk_heat,
    output wire [31:0] mbt_chk_decayed,
    output wire [31:0] mbt_chk_snap,
    output wire [15:0] mbt_chk_fsnap
);

  (* anyseq *) reg [15:0] free_ref;
  (* anyseq *) reg [31:0] free_sum;
  (* anyseq *) reg [31:0] free_heat;
  (* anyseq *) reg [31:0] free_decayed;
  (* anyseq *) reg [31:0] free_snap;
  (* anyseq *) reg [15:0] free_fin;
  (* anyseq *) reg [39:0] free_cmd_heat;
  reg [23:0] mbt_chk_kv_ma_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_chk_kv_ma_s1 <= 24'd0;
    end else begin
      mbt_chk_kv_ma_s1 <= {8'd0, mbt_reg_cfg_kv} * mbt_chk_cmd;
    end
  end

  assign mbt_chk_power_s1    = mbt_chk_kv_ma_s1;
  assign mbt_chk_cmd_heat_s3     = free_cmd_heat;

  assign mbt_chk_ref     = free_ref;
  assign mbt_chk_sum   = free_sum;
  assign mbt_chk_heat         = free_heat;
  assign mbt_chk_decayed = free_decayed;
  assign mbt_chk_snap    = free_snap;
  assign mbt_chk_fsnap     = free_fin;

endmodule
