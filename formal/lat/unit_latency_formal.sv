// ============================================================================
// unit_latency_formal.sv : proof harness, fixed unit latencies
// ============================================================================

module unit_latency_formal #(
    parameter OPTION_ON = 1
) (
    clk,
    in_valid,
    in_kind,
    in_rec,
    free
);

  `include "mbt_defs.vh"

  localparam FREE_W = 512;

  // ==========================================================================
  // Figure under proof
  // ==========================================================================
  // Latency and record spacing are the unit's own constants, so the top
  // proof's contract models and these runs state the same figure. Sample
  // beats (log, reduce) come in any cycle.
`ifdef UNIT_LOG
  `include "mbt_log_defs.vh"
  localparam LAT = MBT_LOG_LAT;
  localparam GAP = 1;
`endif
`ifdef UNIT_RED
  `include "mbt_red_defs.vh"
  localparam LAT = MBT_RED_LAT;
  localparam GAP = 1;
`endif
`ifdef UNIT_ANG
  `include "mbt_ang_defs.vh"
  localparam LAT = MBT_ANG_LAT;
  localparam GAP = MBT_ANG_II;
`endif
`ifdef UNIT_ZRF
  `include "mbt_zrf_defs.vh"
  localparam LAT = (OPTION_ON != 0) ? MBT_ZRF_LAT : MBT_ZRF_LAT_OFF;
  localparam GAP = MBT_ZRF_II;
  localparam QUEUE_DEPTH = MBT_ZRF_FIFO_DEPTH;
`endif
`ifdef UNIT_FIT
  `include "mbt_fit_defs.vh"
  localparam LAT = MBT_FIT_LAT;
  localparam GAP = MBT_FIT_II;
  localparam QUEUE_DEPTH = MBT_FIT_QUEUE;
`endif
`ifdef UNIT_MOD
  `include "mbt_mod_defs.vh"
  localparam LAT = MBT_MOD_LAT;
  localparam GAP = MBT_MOD_II;
  localparam QUEUE_DEPTH = MBT_MOD_FIFO_DEPTH;
`endif
`ifdef UNIT_LIM
  `include "mbt_lim_defs.vh"
  localparam LAT = MBT_LIM_LAT;
  localparam GAP = MBT_LIM_II;
`endif
`ifdef UNIT_CHK
  `include "mbt_chk_defs.vh"
  localparam LAT = MBT_CHK_LAT;
  localparam GAP = MBT_CHK_II;
`endif

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Every input is free in every cycle. View records keep the unit's
  // initiation interval, sample beats come in any cycle.
  input wire clk;
  input wire in_valid;
  input wire [MBT_KIND_W-1:0] in_kind;
  input wire [MBT_REC_W-1:0] in_rec;
  input wire [FREE_W-1:0] free;

  reg         first_cycle = 1'b1;
  wire        rst_n = !first_cycle;
  reg [LAT:1] delay_valid;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // The spacing invariants are needed only where records wait in a queue
  record_spacing #(
      .GAP       (GAP),
      .DEPTH     (LAT),
`ifdef REC_FIFO
      .INVARIANTS(1)
`else
      .INVARIANTS(0)
`endif
  ) u_spacing (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .delay_valid(delay_valid)
  );

  // ==========================================================================
  // Unit
  // ==========================================================================
  // RAM read data is free (ram_sp_free.sv) and so is every data and
  // configuration input. The arithmetic stays in the netlist, but nothing
  // outside the cone of the output valid survives optimization, and a free
  // value can only add behaviour, so a latency proved here holds for every
  // stored value and every operand.
  reg  [MBT_KIND_W-1:0] delay_kind  [1:LAT];
  reg  [ MBT_SEQ_W-1:0] delay_seq   [1:LAT];
  wire                  out_valid;
  wire [ MBT_REC_W-1:0] out_rec;
  wire [MBT_KIND_W-1:0] out_kind;
  wire                  in_counted;

`ifdef UNIT_LOG
  assign out_rec = {MBT_REC_W{1'b0}};
  assign in_counted = in_valid;
  wire [MBT_P_W-1:0] log_p;
  wire [        9:0] log_ch;
  wire [        2:0] log_rg;

  mbt_log #(
      .BEAM_HARDENING_ON(OPTION_ON)
  ) u_unit (
      .clk               (clk),
      .rst_n             (rst_n),
      .mbt_reg_cfg_bhc_c1(free[15:0]),
      .mbt_reg_cfg_bhc_c2(free[31:16]),
      .mbt_reg_cfg_bhc_c3(free[47:32]),
      .mbt_ing_smp_valid (in_valid),
      .mbt_ing_smp_kind  (in_kind),
      .mbt_ing_smp_data  (free[71:48]),
      .mbt_ing_smp_ch    (free[81:72]),
      .mbt_ing_smp_rg    (free[84:82]),
      .mbt_log_smp_valid (out_valid),
      .mbt_log_smp_kind  (out_kind),
      .mbt_log_smp_p     (log_p),
      .mbt_log_smp_ch    (log_ch),
      .mbt_log_smp_rg    (log_rg)
  );
`endif

`ifdef UNIT_RED
  assign out_rec = {MBT_REC_W{1'b0}};
  // the metric follows the CLOSE beat of the view
  assign in_counted = in_valid && (in_kind == MBT_KIND_CLOSE);
  assign out_kind   = delay_kind[LAT];
  wire [MBT_P_W-1:0] red_metric;

  mbt_red u_unit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mbt_reg_cfg_nch      (free[MBT_NCH_W-1:0]),
      .mbt_reg_cfg_nrg      (free[MBT_NRG_W+15:16]),
      .mbt_reg_cfg_helical  (free[20]),
      .mbt_reg_cfg_lead_last(free[21]),
      .mbt_log_smp_valid    (in_valid),
      .mbt_log_smp_kind     (in_kind),
      .mbt_log_smp_p        (free[47:32]),
      .mbt_log_smp_ch       (free[57:48]),
      .mbt_log_smp_rg       (free[60:58]),
      .mbt_red_valid        (out_valid),
      .mbt_red_metric       (red_metric)
  );
`endif

`ifdef UNIT_ANG
  assign in_counted = in_valid;
  assign out_kind   = delay_kind[LAT];
  wire                 ang_slot;
  wire                 ang_attached;
  wire [MBT_REC_W-1:0] ang_rec;
  assign out_rec = ang_rec;

  mbt_ang u_unit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_cfg_load       (free[0]),
      .mbt_reg_cfg_nviews     (free[MBT_NVIEWS_W+15:16]),
      .mbt_reg_cfg_lookahead  (free[MBT_LOOKAHEAD_W+31:32]),
      .mbt_reg_drv_nom_incr   (free[MBT_INCR_W+63:64]),
      .mbt_reg_commit_armed   (free[1]),
      .mbt_ang_commit_slot    (ang_slot),
      .mbt_ing_rec_valid      (in_valid),
      .mbt_ing_rec            (in_rec),
      .mbt_ang_rec_valid      (out_valid),
      .mbt_ang_rec            (ang_rec)
  );
`endif

`ifdef UNIT_ZRF
  assign in_counted = in_valid;
  assign out_kind   = delay_kind[LAT];
  wire [MBT_ZTAB_W-1:0] zrf_rdata;
  wire [ MBT_REC_W-1:0] zrf_rec;
  assign out_rec = zrf_rec;

  mbt_zrf #(
      .ZREF_ON(OPTION_ON)
  ) u_unit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mbt_reg_cfg_load     (free[0]),
      .mbt_reg_cfg_lookahead(free[MBT_LOOKAHEAD_W+15:16]),
      .mbt_reg_shd_z_origin (free[MBT_COUCH_W+31:32]),
      .mbt_reg_shd_z_scale  (free[127:64]),
      .mbt_reg_ztab_req     (free[1]),
      .mbt_reg_ztab_we      (free[2]),
      .mbt_reg_ztab_addr    (free[MBT_ZTAB_AW+127:128]),
      .mbt_reg_ztab_wdata   (free[MBT_ZTAB_W+159:160]),
      .mbt_zrf_ztab_rdata   (zrf_rdata),
      .mbt_ang_rec_valid    (in_valid),
      .mbt_ang_rec          (in_rec),
      .mbt_zrf_rec_valid    (out_valid),
      .mbt_zrf_rec          (zrf_rec)
  );
`endif

`ifdef UNIT_FIT
  assign in_counted = in_valid;
  assign out_kind   = delay_kind[LAT];
  wire [MBT_REC_W-1:0] fit_rec;
  assign out_rec = fit_rec;

  mbt_fit #(
      .OPPOSITE_ON(OPTION_ON),
      .RING_DEPTH (16),
      .RING_AW    (4)
  ) u_unit (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .mbt_reg_cfg_load         (free[0]),
      .mbt_reg_cfg_lookahead    (free[MBT_LOOKAHEAD_W+15:16]),
      .mbt_reg_cfg_fit_det_floor(free[63:32]),
      .mbt_reg_drv_window       (free[MBT_WINDOW_W+63:64]),
      .mbt_reg_shd_p_ref        (free[MBT_P_W+95:96]),
      .mbt_reg_shd_blend        (free[MBT_Q15_W+127:128]),
      .mbt_reg_shd_opp_weight   (free[MBT_Q15_W+159:160]),
      .mbt_join_rec_valid       (in_valid),
      .mbt_join_rec             (in_rec),
      .mbt_fit_rec_valid        (out_valid),
      .mbt_fit_rec              (fit_rec)
  );
`endif

`ifdef UNIT_MOD
  assign in_counted = in_valid;
  assign out_kind   = delay_kind[LAT];
  wire [MBT_REC_W-1:0] mod_rec;
  assign out_rec = mod_rec;

  mbt_mod #(
      .ORGAN_WINDOW_ON(OPTION_ON)
  ) u_unit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_cfg_load       (free[0]),
      .mbt_reg_shd_ma_ref     (free[MBT_MA_W+15:16]),
      .mbt_reg_shd_gamma      (free[MBT_Q15_W+31:32]),
      .mbt_reg_shd_p_ref      (free[MBT_P_W+47:48]),
      .mbt_reg_shd_organ_start(free[MBT_ANGLE_W+63:64]),
      .mbt_reg_shd_organ_width(free[MBT_ANGLE_W+95:96]),
      .mbt_reg_shd_organ_ramp (free[MBT_ANGLE_W+127:128]),
      .mbt_reg_shd_organ_floor(free[MBT_Q15_W+159:160]),
      .mbt_fit_rec_valid      (in_valid),
      .mbt_fit_rec            (in_rec),
      .mbt_ecg_weight         (free[MBT_Q15_W+191:192]),
      .mbt_mod_rec_valid      (out_valid),
      .mbt_mod_rec            (mod_rec)
  );
`endif

`ifdef UNIT_LIM
  assign in_counted = in_valid;
  assign out_kind   = delay_kind[LAT];
  wire [     MBT_REC_W-1:0] lim_rec;
  assign out_rec = lim_rec;
  wire [    MBT_HEAT_W-1:0] lim_heat;
  wire                      lim_evt_valid;
  wire [MBT_EVT_CODE_W-1:0] lim_evt_code;
  wire [     MBT_SEQ_W-1:0] lim_evt_seq;
  wire [MBT_EVT_DATA_W-1:0] lim_evt_data;

  mbt_lim #(
      .RING_DEPTH(16),
      .RING_AW   (4)
  ) u_unit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_enable         (free[0]),
      .mbt_reg_cfg_load       (free[1]),
      .mbt_reg_hist_clear     (free[2]),
      .mbt_reg_heat_init      (free[3]),
      .mbt_reg_cfg_nviews     (free[MBT_NVIEWS_W+15:16]),
      .mbt_reg_cfg_view_period(free[MBT_PERIOD_W+31:32]),
      .mbt_reg_cfg_kv         (free[MBT_KV_W+63:64]),
      .mbt_reg_cfg_ma_min     (free[MBT_MA_W+79:80]),
      .mbt_reg_cfg_ma_max     (free[MBT_MA_W+95:96]),
      .mbt_reg_cfg_heat_kcool (free[127:96]),
      .mbt_reg_cfg_heat_kheat (free[143:128]),
      .mbt_reg_cfg_heat_shift (free[149:144]),
      .mbt_reg_cfg_heat_init  (free[MBT_HEAT_W+159:160]),
      .mbt_reg_shd_slew_up    (free[MBT_MA_W+191:192]),
      .mbt_reg_shd_slew_down  (free[MBT_MA_W+207:208]),
      .mbt_reg_shd_heat_limit (free[MBT_HEAT_W+223:224]),
      .mbt_reg_shd_budget     (free[MBT_BUDGET_W+255:256]),
      .mbt_reg_shd_fallback   (free[MBT_MA_W+287:288]),
      .mbt_reg_drv_pcap_ma    (free[MBT_MA_W+303:304]),
      .mbt_reg_drv_heat_recip (free[MBT_HEAT_RECIP_W+319:320]),
      .mbt_chk_safe           (free[4]),
      .mbt_chk_fin_valid      (free[5]),
      .mbt_chk_fin_ma         (free[MBT_MA_W+383:384]),
      .mbt_mod_rec_valid      (in_valid),
      .mbt_mod_rec            (in_rec),
      .mbt_lim_rec_valid      (out_valid),
      .mbt_lim_rec            (lim_rec),
      .mbt_lim_heat           (lim_heat),
      .mbt_lim_evt_valid      (lim_evt_valid),
      .mbt_lim_evt_code       (lim_evt_code),
      .mbt_lim_evt_seq        (lim_evt_seq),
      .mbt_lim_evt_data       (lim_evt_data)
  );
`endif

`ifdef UNIT_CHK
  assign in_counted = in_valid;
  assign out_kind   = delay_kind[LAT];
  wire [     MBT_REC_W-1:0] chk_rec;
  assign out_rec = chk_rec;
  wire                      chk_fin_valid;
  wire [      MBT_MA_W-1:0] chk_fin_ma;
  wire                      chk_safe;
  wire [   MBT_CAUSE_W-1:0] chk_cause;
  wire                      chk_timeout;
  wire [    MBT_HEAT_W-1:0] chk_heat;
  wire                      chk_evt_valid;
  wire [MBT_EVT_CODE_W-1:0] chk_evt_code;
  wire [     MBT_SEQ_W-1:0] chk_evt_seq;
  wire [MBT_EVT_DATA_W-1:0] chk_evt_data;

  mbt_chk #(
      .RING_DEPTH(16),
      .RING_AW   (4)
  ) u_unit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mbt_reg_enable         (free[0]),
      .mbt_reg_cfg_load       (free[1]),
      .mbt_reg_hist_clear     (free[2]),
      .mbt_reg_heat_init      (free[3]),
      .mbt_reg_safe_clear     (free[4]),
      .mbt_reg_cfg_nviews     (free[MBT_NVIEWS_W+15:16]),
      .mbt_reg_cfg_view_period(free[MBT_PERIOD_W+31:32]),
      .mbt_reg_cfg_kv         (free[MBT_KV_W+63:64]),
      .mbt_reg_cfg_ma_min     (free[MBT_MA_W+79:80]),
      .mbt_reg_cfg_ma_max     (free[MBT_MA_W+95:96]),
      .mbt_reg_cfg_heat_kcool (free[127:96]),
      .mbt_reg_cfg_heat_kheat (free[143:128]),
      .mbt_reg_cfg_heat_shift (free[149:144]),
      .mbt_reg_cfg_heat_init  (free[MBT_HEAT_W+159:160]),
      .mbt_reg_shd_slew_up    (free[MBT_MA_W+191:192]),
      .mbt_reg_shd_slew_down  (free[MBT_MA_W+207:208]),
      .mbt_reg_shd_power_cap  (free[MBT_POWER_W+223:224]),
      .mbt_reg_shd_heat_limit (free[MBT_HEAT_W+255:256]),
      .mbt_reg_shd_budget     (free[MBT_BUDGET_W+287:288]),
      .mbt_reg_shd_fallback   (free[MBT_MA_W+319:320]),
      .mbt_reg_drv_heat_recip (free[MBT_HEAT_RECIP_W+335:336]),
      .mbt_ing_rec_valid      (free[5]),
      .mbt_ing_rec            ({(MBT_REC_W / 8) {free[391:384]}}),
      .mbt_ing_skip_end       (free[6]),
      .mbt_ing_busy           (free[7]),
      .mbt_glk_cause          (free[407:400]),
      .mbt_mod_rec_valid      (free[8]),
      .mbt_lim_rec_valid      (in_valid),
      .mbt_lim_rec            (in_rec),
      .mbt_chk_rec_valid      (out_valid),
      .mbt_chk_rec            (chk_rec),
      .mbt_chk_fin_valid      (chk_fin_valid),
      .mbt_chk_fin_ma         (chk_fin_ma),
      .mbt_chk_safe           (chk_safe),
      .mbt_chk_fallback       (),
      .mbt_chk_cause          (chk_cause),
      .mbt_chk_view_timeout   (chk_timeout),
      .mbt_chk_heat           (chk_heat),
      .mbt_chk_evt_valid      (chk_evt_valid),
      .mbt_chk_evt_code       (chk_evt_code),
      .mbt_chk_evt_seq        (chk_evt_seq),
      .mbt_chk_evt_data       (chk_evt_data)
  );
`endif

  // ==========================================================================
  // Latency
  // ==========================================================================
  // Each counted input is delayed by the figure; the output valid must match
  // it in every cycle, so no output comes early, late, twice or not at all.
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid <= {LAT{1'b0}};
    end else begin
      delay_valid[1] <= in_counted;
      delay_kind[1]  <= in_kind;
      delay_seq[1]   <= in_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W];
      for (i = 2; i <= LAT; i = i + 1) begin
        delay_valid[i] <= delay_valid[i-1];
        delay_kind[i]  <= delay_kind[i-1];
        delay_seq[i]   <= delay_seq[i-1];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (out_valid == delay_valid[LAT]);
      if (out_valid) assert (out_kind == delay_kind[LAT]);
`ifdef RECORD_SEQ
      // the record that leaves is the one that came in
      if (out_valid) assert (out_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W] == delay_seq[LAT]);
`endif
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================
  // A record leaves exactly LAT cycles after it arrived, and a second one
  // follows it at the closest spacing the environment allows.
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef RECORD_SEQ
      cover (out_valid && delay_valid[LAT] &&
             out_rec[MBT_REC_SEQ_LSB+:MBT_SEQ_W] == delay_seq[LAT]);
`else
      cover (out_valid && delay_valid[LAT]);
`endif
    end
  end

  spacing_cover #(
      .GAP(GAP)
  ) u_out_spacing (
      .clk  (clk),
      .rst_n(rst_n),
      .pulse(out_valid)
  );

`ifdef UNIT_ANG
  // ==========================================================================
  // Attach stage
  // ==========================================================================
  // A commit is attached in stage s9, one cycle before the record leaves.
  // The register unit attaches it when the slot meets its armed signal.
  assign ang_attached = ang_slot && free[1];

  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_unit.mbt_ang_valid_s9 == delay_valid[LAT-1]);
      if (ang_slot) assert (u_unit.mbt_ang_valid_s9);
      if (ang_attached) assert (u_unit.mbt_ang_valid_s9);
    end
  end

  // an attached record leaves in the next cycle
  reg attached_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attached_seen <= 1'b0;
    end else begin
      attached_seen <= ang_attached;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (attached_seen && out_valid);
    end
  end
`endif

`ifdef RECORD_SEQ
`ifdef REC_FIFO
  // ==========================================================================
  // Induction invariants, record queue
  // ==========================================================================
  // Records wait in the unit's queue from the cycle after they arrive until
  // they leave, oldest at the read pointer.
  integer k;
  reg [3:0] in_queue;
  reg [MBT_SEQ_W-1:0] first_seq;
  reg [MBT_SEQ_W-1:0] second_seq;
  reg [3:0] found;

  always @(*) begin
    in_queue   = 4'd0;
    found      = 4'd0;
    first_seq  = {MBT_SEQ_W{1'b0}};
    second_seq = {MBT_SEQ_W{1'b0}};
    for (k = LAT - 1; k >= 1; k = k - 1) begin
      if (delay_valid[k]) begin
        if (found == 4'd0) first_seq = delay_seq[k];
        if (found == 4'd1) second_seq = delay_seq[k];
        found = found + 1'b1;
      end
    end
    in_queue = found;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (`REC_FIFO.fill == in_queue);
      assert (`REC_FIFO.wr_ptr == ((`REC_FIFO.rd_ptr + in_queue >= QUEUE_DEPTH) ?
                                   `REC_FIFO.rd_ptr + in_queue - QUEUE_DEPTH :
                                   `REC_FIFO.rd_ptr + in_queue));
      if (in_queue >= 1)
        assert (`REC_FIFO.mem[`REC_FIFO.rd_ptr][MBT_REC_SEQ_LSB+:MBT_SEQ_W] == first_seq);
      if (in_queue >= 2)
        assert (`REC_FIFO.mem[(`REC_FIFO.rd_ptr == QUEUE_DEPTH - 1) ? 0 : `REC_FIFO.rd_ptr + 1]
                [MBT_REC_SEQ_LSB+:MBT_SEQ_W] == second_seq);
    end
  end
`endif
`endif

endmodule
