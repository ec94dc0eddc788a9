// ============================================================================
// mbt_fit_sva.sv : fit unit bound checker
// ============================================================================

module mbt_fit_sva (
    clk,
    rst_n,
    mbt_reg_cfg_load,
    mbt_reg_drv_window,
    mbt_join_rec_valid,
    mbt_join_rec,
    mbt_fit_rec_valid,
    mbt_fit_rec,
    queue_empty,
    queue_full,
    queue_pop,
    side_empty,
    side_full,
    side_push,
    side_pop,
    opp_valid,
    sum_valid,
    solve_valid,
    solve_step,
    sum_n,
    sum_c,
    sum_s,
    sum_cc,
    sum_ss,
    sum_cs,
    sum_p,
    sum_pc,
    sum_ps,
    sum_window,
    add_valid,
    add_sub,
    add_c,
    add_s,
    add_cc,
    add_ss,
    add_cs,
    add_p,
    add_pc,
    add_ps,
    ring_slot,
    leave_valid,
    leave_trusted,
    trig_in_valid,
    trig_in_angle,
    trig_in_tag
);

  // Shared definitions are included whole, so most of them go unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_fit_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter OPPOSITE_ON = 1;
  parameter RING_DEPTH = 4096;
  parameter RING_AW = 12;

  input wire clk;
  input wire rst_n;
  input wire mbt_reg_cfg_load;
  input wire [MBT_WINDOW_W-1:0] mbt_reg_drv_window;
  input wire mbt_join_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_join_rec;
  input wire mbt_fit_rec_valid;
  input wire [MBT_REC_W-1:0] mbt_fit_rec;
  input wire queue_empty;
  input wire queue_full;
  input wire queue_pop;
  input wire side_empty;
  input wire side_full;
  input wire side_push;
  input wire side_pop;
  input wire opp_valid;
  input wire sum_valid;
  input wire solve_valid;
  input wire [MBT_FIT_STEP_W-1:0] solve_step;
  input wire [MBT_FIT_N_W-1:0] sum_n;
  input wire [MBT_FIT_S1_W-1:0] sum_c;
  input wire [MBT_FIT_S1_W-1:0] sum_s;
  input wire [MBT_FIT_S2_W-1:0] sum_cc;
  input wire [MBT_FIT_S2_W-1:0] sum_ss;
  input wire [MBT_FIT_S2_W-1:0] sum_cs;
  input wire [MBT_FIT_SP_W-1:0] sum_p;
  input wire [MBT_FIT_SPT_W-1:0] sum_pc;
  input wire [MBT_FIT_SPT_W-1:0] sum_ps;
  input wire [MBT_WINDOW_W-1:0] sum_window;
  input wire add_valid;
  input wire add_sub;
  input wire [15:0] add_c;
  input wire [15:0] add_s;
  input wire [31:0] add_cc;
  input wire [31:0] add_ss;
  input wire [31:0] add_cs;
  input wire [16:0] add_p;
  input wire [32:0] add_pc;
  input wire [32:0] add_ps;
  input wire [4:0] ring_slot;
  input wire leave_valid;
  input wire leave_trusted;
  input wire trig_in_valid;
  input wire [MBT_ANGLE_W-1:0] trig_in_angle;
  input wire [17:0] trig_in_tag;

  // ==========================================================================
  // Record spacing, queues and load
  // ==========================================================================
  integer since_input;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_input <= MBT_FIT_II;
    end else if (mbt_join_rec_valid) begin
      since_input <= 1;
    end else if (since_input < MBT_FIT_II) begin
      since_input <= since_input + 1;
    end
  end

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_join_rec_valid |-> since_input >= MBT_FIT_II)
  else $error("fit: records closer than MBT_FIT_II");

  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_join_rec_valid |-> !queue_full || queue_pop)
  else $error("fit: record queue overflow");

  a_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !queue_empty)
  else $error("fit: record queue underflow");

  a_side_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) side_push |-> !side_full || side_pop)
  else $error("fit: side queue overflow");

  a_side_push :
  assert property (@(posedge clk) disable iff (!rst_n) side_push == $past(sum_valid))
  else $error("fit: side entry not one cycle after the sums");

  a_opp_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (OPPOSITE_ON != 0) |-> opp_valid == side_push)
  else $error("fit: opposite value not ready with the side entry");

  a_side_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) side_pop |-> !side_empty)
  else $error("fit: side queue underflow");

  // The solve holds one record at a time, so the sums of the next record
  // must find its step counter idle.
  a_solve_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_valid |-> solve_step == MBT_FIT_STEP_IDLE)
  else $error("fit: sums of a record while the solve is busy");

  // The ring port serves one record's slot at a time.
  a_ring_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ring_slot))
  else $error("fit: ring accesses of two records in one cycle");

  a_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_reg_cfg_load |-> queue_empty)
  else $error("fit: load with records in flight");

  // ==========================================================================
  // Latency and sequence
  // ==========================================================================
  reg [MBT_FIT_LAT-1:0] in_pipe;
  reg                   seq_seen;
  reg [      MBT_SEQ_W-1:0] seq_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pipe  <= {MBT_FIT_LAT{1'b0}};
      seq_seen <= 1'b0;
      seq_last <= {MBT_SEQ_W{1'b0}};
    end else begin
      in_pipe <= {in_pipe[MBT_FIT_LAT-2:0], mbt_join_rec_valid};
      if (mbt_join_rec_valid) begin
        seq_seen <= 1'b1;
        seq_last <= mbt_join_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W];
      end else if (mbt_reg_cfg_load) begin
        seq_seen <= 1'b0;
      end
    end
  end

  reg [MBT_FIT_SOLVE_LAT-1:0] solve_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_pipe <= {MBT_FIT_SOLVE_LAT{1'b0}};
    end else begin
      solve_pipe <= {solve_pipe[MBT_FIT_SOLVE_LAT-2:0], sum_valid};
    end
  end

  a_solve_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      solve_valid == solve_pipe[MBT_FIT_SOLVE_LAT-1])
  else $error("fit: fit value not MBT_FIT_SOLVE_LAT cycles after the sums");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) mbt_fit_rec_valid == in_pipe[MBT_FIT_LAT-1])
  else $error("fit: output not MBT_FIT_LAT cycles after its input");

  a_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_join_rec_valid && seq_seen && !mbt_reg_cfg_load |->
      mbt_join_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W] == seq_last + 1'b1)
  else $error("fit: sequence numbers not consecutive");

  // ==========================================================================
  // Flags
  // ==========================================================================
  wire out_ref = mbt_fit_rec[MBT_REC_FLAGS_LSB+MBT_FLG_REF_ONLY];
  wire out_opp = mbt_fit_rec[MBT_REC_FLAGS_LSB+MBT_FLG_OPP_USED];
  wire out_fit = mbt_fit_rec[MBT_REC_FLAGS_LSB+MBT_FLG_FIT_USED];

  a_ref_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_fit_rec_valid |-> out_ref == !(out_opp || out_fit))
  else $error("fit: REF_ONLY inconsistent with FIT_USED and OPP_USED");

  a_no_opposite :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbt_fit_rec_valid && (OPPOSITE_ON == 0) |-> !out_opp)
  else $error("fit: opposite view used in a build without it");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) sum_valid |-> sum_n <= {1'b0, sum_window})
  else $error("fit: window count above W");

  // ==========================================================================
  // Exact window sums
  // ==========================================================================
  // Every entry's terms are captured as they are added. After each record
  // the nine sums must equal the captured terms of the valid entries of the
  // window, which holds only if the leaving terms recomputed from the ring
  // are exactly those that were added.
  localparam TERMS_W = MBT_FIT_N_W + 2 * MBT_FIT_S1_W + 3 * MBT_FIT_S2_W + MBT_FIT_SP_W +
      2 * MBT_FIT_SPT_W;

  reg                          shadow_valid [0:RING_DEPTH-1];
  reg signed [ MBT_FIT_S1_W-1:0] shadow_c     [0:RING_DEPTH-1];
  reg signed [ MBT_FIT_S1_W-1:0] shadow_s     [0:RING_DEPTH-1];
  reg signed [ MBT_FIT_S2_W-1:0] shadow_cc    [0:RING_DEPTH-1];
  reg signed [ MBT_FIT_S2_W-1:0] shadow_ss    [0:RING_DEPTH-1];
  reg signed [ MBT_FIT_S2_W-1:0] shadow_cs    [0:RING_DEPTH-1];
  reg signed [ MBT_FIT_SP_W-1:0] shadow_p     [0:RING_DEPTH-1];
  reg signed [MBT_FIT_SPT_W-1:0] shadow_pc    [0:RING_DEPTH-1];
  reg signed [MBT_FIT_SPT_W-1:0] shadow_ps    [0:RING_DEPTH-1];
  reg        [  MBT_ANGLE_W-1:0] shadow_angle [0:RING_DEPTH-1];
  reg        [      MBT_P_W-1:0] shadow_metric[0:RING_DEPTH-1];
  integer                        views;
  integer                        window;
  integer                        rec_views;
  integer                        rec_window;
  reg        [      RING_AW-1:0] rec_slot;
  reg                            check_now;
  reg signed [  MBT_FIT_N_W-1:0] ref_n;
  reg signed [ MBT_FIT_S1_W-1:0] ref_c;
  reg signed [ MBT_FIT_S1_W-1:0] ref_s;
  reg signed [ MBT_FIT_S2_W-1:0] ref_cc;
  reg signed [ MBT_FIT_S2_W-1:0] ref_ss;
  reg signed [ MBT_FIT_S2_W-1:0] ref_cs;
  reg signed [ MBT_FIT_SP_W-1:0] ref_p;
  reg signed [MBT_FIT_SPT_W-1:0] ref_pc;
  reg signed [MBT_FIT_SPT_W-1:0] ref_ps;
  reg        [      TERMS_W-1:0] got_sums;
  integer                        i;
  integer                        span;
  reg        [      RING_AW-1:0] slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      views     <= 0;
      window    <= 0;
      check_now <= 1'b0;
    end else begin
      check_now <= sum_valid;
      if (mbt_reg_cfg_load) begin
        window <= mbt_reg_drv_window;
        views  <= 0;
      end
      if (mbt_join_rec_valid) begin
        rec_window = mbt_reg_cfg_load ? mbt_reg_drv_window : window;
        rec_views  = (mbt_reg_cfg_load ? 0 : views) + 1;
        if (rec_views > MBT_FIT_VIEWS_MAX) rec_views = MBT_FIT_VIEWS_MAX;
        views <= rec_views;
        rec_slot <= mbt_join_rec[MBT_REC_SEQ_LSB+:RING_AW];
        shadow_valid[mbt_join_rec[MBT_REC_SEQ_LSB+:RING_AW]] <=
            !mbt_join_rec[MBT_REC_FLAGS_LSB+MBT_FLG_PRED_ONLY] && (rec_window != 0);
        shadow_angle[mbt_join_rec[MBT_REC_SEQ_LSB+:RING_AW]] <=
            mbt_join_rec[MBT_REC_ANGLE_LSB+:MBT_ANGLE_W];
        shadow_metric[mbt_join_rec[MBT_REC_SEQ_LSB+:RING_AW]] <=
            mbt_join_rec[MBT_REC_METRIC_LSB+:MBT_P_W];
      end
      if (add_valid && !add_sub) begin
        shadow_c[rec_slot]  <= $signed(add_c);
        shadow_s[rec_slot]  <= $signed(add_s);
        shadow_cc[rec_slot] <= $signed(add_cc);
        shadow_ss[rec_slot] <= $signed(add_ss);
        shadow_cs[rec_slot] <= $signed(add_cs);
        shadow_p[rec_slot]  <= $signed(add_p);
        shadow_pc[rec_slot] <= $signed(add_pc);
        shadow_ps[rec_slot] <= $signed(add_ps);
      end
      if (sum_valid) begin
        ref_n  = 0;
        ref_c  = 0;
        ref_s  = 0;
        ref_cc = 0;
        ref_ss = 0;
        ref_cs = 0;
        ref_p  = 0;
        ref_pc = 0;
        ref_ps = 0;
        span   = (rec_window < rec_views) ? rec_window : rec_views;
        for (i = 0; i < span; i = i + 1) begin
          slot = rec_slot - i[RING_AW-1:0];
          if (shadow_valid[slot]) begin
            ref_n  = ref_n + 1;
            ref_c  = ref_c + shadow_c[slot];
            ref_s  = ref_s + shadow_s[slot];
            ref_cc = ref_cc + shadow_cc[slot];
            ref_ss = ref_ss + shadow_ss[slot];
            ref_cs = ref_cs + shadow_cs[slot];
            ref_p  = ref_p + shadow_p[slot];
            ref_pc = ref_pc + shadow_pc[slot];
            ref_ps = ref_ps + shadow_ps[slot];
          end
        end
        got_sums <= {sum_n, sum_c, sum_s, sum_cc, sum_ss, sum_cs, sum_p, sum_pc, sum_ps};
      end
    end
  end

  a_window_sums :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_now |-> got_sums == {ref_n, ref_c, ref_s, ref_cc, ref_ss, ref_cs, ref_p, ref_pc, ref_ps})
  else $error("fit: running sums differ from the sum of the stored window");

  // The leaving entry enters the shared sin, cos and term path with the
  // angle, metric and valid bit it was stored with.
  wire [RING_AW-1:0] leave_slot = rec_slot - rec_window[RING_AW-1:0];

  a_leave_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      leave_valid && leave_trusted |->
      trig_in_valid && (trig_in_angle == shadow_angle[leave_slot]) &&
      (trig_in_tag == {shadow_valid[leave_slot], 1'b1, shadow_metric[leave_slot]}))
  else $error("fit: leaving entry differs from the entry stored");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_ref_only :
  cover property (@(posedge clk) disable iff (!rst_n) mbt_fit_rec_valid && out_ref);
  c_fit_only :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_fit_rec_valid && out_fit && !out_opp);
  c_opposite_only :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_fit_rec_valid && out_opp && !out_fit);
  c_blend :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_fit_rec_valid && out_opp && out_fit);
  c_bad_view :
  cover property (@(posedge clk) disable iff (!rst_n)
      mbt_fit_rec_valid && mbt_fit_rec[MBT_REC_FLAGS_LSB+MBT_FLG_PRED_ONLY]);

endmodule

bind mbt_fit mbt_fit_sva #(
    .OPPOSITE_ON(OPPOSITE_ON),
    .RING_DEPTH (RING_DEPTH),
    .RING_AW    (RING_AW)
) u_fit_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .mbt_reg_cfg_load  (mbt_reg_cfg_load),
    .mbt_reg_drv_window(mbt_reg_drv_window),
    .mbt_join_rec_valid(mbt_join_rec_valid),
    .mbt_join_rec      (mbt_join_rec),
    .mbt_fit_rec_valid (mbt_fit_rec_valid),
    .mbt_fit_rec       (mbt_fit_rec),
    .queue_empty       (mbt_fit_queue_empty),
    .queue_full        (mbt_fit_queue_full),
    .queue_pop         (mbt_fit_queue_pop),
    .side_empty        (mbt_fit_side_empty),
    .side_full         (mbt_fit_side_full),
    .side_push         (mbt_fit_side_push),
    .side_pop          (mbt_fit_solve_valid),
    .opp_valid         (mbt_fit_opp_valid),
    .sum_valid         (mbt_fit_sum_valid),
    .solve_valid       (mbt_fit_solve_valid),
    .solve_step        (u_solve.mbt_fit_step),
    .sum_n             (mbt_fit_sum_n),
    .sum_c             (mbt_fit_sum_c),
    .sum_s             (mbt_fit_sum_s),
    .sum_cc            (mbt_fit_sum_cc),
    .sum_ss            (mbt_fit_sum_ss),
    .sum_cs            (mbt_fit_sum_cs),
    .sum_p             (mbt_fit_sum_p),
    .sum_pc            (mbt_fit_sum_pc),
    .sum_ps            (mbt_fit_sum_ps),
    .sum_window        (mbt_fit_sum_window),
    .add_valid         (u_sums.mbt_fit_add_valid),
    .add_sub           (u_sums.mbt_fit_add_sub),
    .add_c             (u_sums.mbt_fit_add_c),
    .add_s             (u_sums.mbt_fit_add_s),
    .add_cc            (u_sums.mbt_fit_add_cc),
    .add_ss            (u_sums.mbt_fit_add_ss),
    .add_cs            (u_sums.mbt_fit_add_cs),
    .add_p             (u_sums.mbt_fit_add_p),
    .add_pc            (u_sums.mbt_fit_add_pc),
    .add_ps            (u_sums.mbt_fit_add_ps),
    .ring_slot         ({
      u_sums.mbt_fit_valid_s1,
      u_sums.mbt_fit_valid_s2,
      u_sums.mbt_fit_valid_s3,
      u_sums.mbt_fit_valid_s4,
      u_sums.mbt_fit_valid_s5
    }),
    .leave_valid       (u_sums.mbt_fit_valid_s2),
    .leave_trusted     (u_sums.mbt_fit_leave_ok_s2),
    .trig_in_valid     (u_sums.mbt_fit_trig_in_valid),
    .trig_in_angle     (u_sums.mbt_fit_trig_in_angle),
    .trig_in_tag       (u_sums.mbt_fit_trig_in_tag)
);

// ----------------------------------------------------------------------------
// Ring coverage
// ----------------------------------------------------------------------------
module mbt_fit_sums_cov #(
    parameter RING_AW = 12
) (
    input logic               clk,
    input logic               rst_n,
    input logic               valid_s3,
    input logic               opp_allowed_s3,
    input logic [RING_AW-1:0] opp_addr,
    input logic               opp_entry_valid
);

  c_bad_opposite_at_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_s3 && opp_allowed_s3 && !opp_entry_valid &&
      (opp_addr == {RING_AW{1'b0}} || opp_addr == {RING_AW{1'b1}}));

endmodule

bind mbt_fit_sums mbt_fit_sums_cov #(
    .RING_AW(RING_AW)
) u_mbt_fit_sums_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .valid_s3       (mbt_fit_valid_s3),
    .opp_allowed_s3 (mbt_fit_opp_allowed_s3),
    .opp_addr       (mbt_fit_addr_opp_s2),
    .opp_entry_valid(mbt_fit_ram_rdata[MBT_FIT_ENT_VALID])
);

// ----------------------------------------------------------------------------
// Opposite-view correction
// ----------------------------------------------------------------------------
module mbt_fit_opp_sva (
    clk,
    rst_n,
    valid_s6,
    valid_s7,
    weight,
    popp_s7,
    corr_sum
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_fit_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire valid_s6;
  input wire valid_s7;
  input wire [MBT_Q15_W-1:0] weight;
  input wire [MBT_P_W-1:0] popp_s7;
  input wire [MBT_FIT_OP_W:0] corr_sum;

  a_weight_limit :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s6 |-> weight <= MBT_Q15_ONE)
  else $error("fit: correction weight above 1.0");

  // A weight of zero leaves the plain opposite entry, bit for bit.
  a_weight_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s7 && (weight == {MBT_Q15_W{1'b0}}) |->
      corr_sum == {{(MBT_FIT_OP_W + 1 - MBT_P_W) {1'b0}}, popp_s7})
  else $error("fit: zero weight changed the opposite entry");

endmodule

bind mbt_fit_opp mbt_fit_opp_sva u_mbt_fit_opp_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid_s6(mbt_fit_valid_s6),
    .valid_s7(mbt_fit_valid_s7),
    .weight  (mbt_fit_weight),
    .popp_s7 (mbt_fit_popp_s7),
    .corr_sum(mbt_fit_corr_sum)
);
