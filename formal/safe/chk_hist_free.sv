// ============================================================================
// chk_hist_free.sv : unconstrained checker history for the safe proofs
// ============================================================================

// The safe-state proofs read no value of the heat, budget or slew history,
// so every output is free in every cycle. The abstraction can only add
// behaviour.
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

  assign slew_ref     = free_ref;
  assign window_sum   = free_sum;
  assign heat         = free_heat;
  assign heat_decayed = free_decayed;
  assign heat_snap    = free_snap;
  assign fin_snap     = free_fin;

endmodule
