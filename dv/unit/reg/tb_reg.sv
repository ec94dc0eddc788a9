// ============================================================================
// tb_reg.sv : register unit testbench with its own reference model
// ============================================================================

`timescale 1ns / 1ps

module tb_reg;

  parameter FULL = 1;

  localparam ORG = FULL;
  localparam ZR = FULL;
  localparam OPP = FULL;
  localparam BHC = FULL;
  localparam RB = FULL;
  localparam ECG = FULL;

  // FEATURE: release 1.0 in 31:16, build parameters in 5:0
  localparam logic [31:0] FEATURE_WORD = {
    8'd1, 8'd0, 10'd0, 1'(ECG), 1'(RB), 1'(BHC), 1'(OPP), 1'(ZR), 1'(ORG)
  };

  localparam int VAL_LAT = 151;
  localparam int HEAT_RECORDS = 3;
  localparam int TAB_RD_LAT = 2;
  localparam int MAX_CYCLES = 2000000;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam logic [15:0] A_FEATURE = 16'h0000;
  localparam logic [15:0] A_CMD = 16'h0004;
  localparam logic [15:0] A_STATUS = 16'h0008;
  localparam logic [15:0] A_VAL_RESULT = 16'h000C;
  localparam logic [15:0] A_INT_STATUS = 16'h0010;
  localparam logic [15:0] A_INT_ENABLE = 16'h0014;
  localparam logic [15:0] A_SEQ = 16'h0018;
  localparam logic [15:0] A_HEAT_LIM = 16'h001C;
  localparam logic [15:0] A_HEAT_CHK = 16'h0020;
  localparam logic [15:0] A_COMMIT_COUNT = 16'h0024;
  localparam logic [15:0] A_EVT_STATUS = 16'h0040;
  localparam logic [15:0] A_EVT_HEAD = 16'h0044;
  localparam logic [15:0] A_EVT_DATA = 16'h0048;
  localparam logic [15:0] A_EVT_DROPS = 16'h004C;
  localparam logic [15:0] A_GEOMETRY = 16'h0100;
  localparam logic [15:0] A_NVIEWS = 16'h0104;
  localparam logic [15:0] A_LOOKAHEAD = 16'h0108;
  localparam logic [15:0] A_SCAN_MODE = 16'h010C;
  localparam logic [15:0] A_KV_SEL = 16'h0110;
  localparam logic [15:0] A_KV0 = 16'h0120;
  localparam logic [15:0] A_KV0_LIMITS = 16'h0124;
  localparam logic [15:0] A_BHC_C1 = 16'h0140;
  localparam logic [15:0] A_BHC_C2 = 16'h0144;
  localparam logic [15:0] A_BHC_C3 = 16'h0148;
  localparam logic [15:0] A_HEAT_KCOOL = 16'h0150;
  localparam logic [15:0] A_HEAT_KHEAT = 16'h0154;
  localparam logic [15:0] A_HEAT_SHIFT = 16'h0158;
  localparam logic [15:0] A_HEAT_INIT = 16'h015C;
  localparam logic [15:0] A_ACK_DEADLINE = 16'h0160;
  localparam logic [15:0] A_LOOP_LATENCY = 16'h0164;
  localparam logic [15:0] A_VIEW_PERIOD = 16'h0168;
  localparam logic [15:0] A_FIT_DET_FLOOR = 16'h016C;
  localparam logic [15:0] A_MA_REF = 16'h0200;
  localparam logic [15:0] A_GAMMA = 16'h0204;
  localparam logic [15:0] A_P_REF = 16'h0208;
  localparam logic [15:0] A_BLEND = 16'h020C;
  localparam logic [15:0] A_ORGAN_START = 16'h0210;
  localparam logic [15:0] A_ORGAN_WIDTH = 16'h0214;
  localparam logic [15:0] A_ORGAN_RAMP = 16'h0218;
  localparam logic [15:0] A_ORGAN_FLOOR = 16'h021C;
  localparam logic [15:0] A_Z_ORIGIN = 16'h0220;
  localparam logic [15:0] A_Z_SCALE = 16'h0224;
  localparam logic [15:0] A_SLEW_UP = 16'h0228;
  localparam logic [15:0] A_SLEW_DOWN = 16'h022C;
  localparam logic [15:0] A_POWER_CAP = 16'h0230;
  localparam logic [15:0] A_HEAT_LIMIT = 16'h0234;
  localparam logic [15:0] A_BUDGET = 16'h0238;
  localparam logic [15:0] A_FALLBACK = 16'h023C;
  localparam logic [15:0] A_RB_TOL = 16'h0240;
  localparam logic [15:0] A_RB_COUNT = 16'h0244;
  localparam logic [15:0] A_OPP_WEIGHT = 16'h0248;
  localparam logic [15:0] A_DRV_PCAP_MA = 16'h0300;
  localparam logic [15:0] A_DRV_RECIP_LO = 16'h0304;
  localparam logic [15:0] A_DRV_RECIP_HI = 16'h0308;
  localparam logic [15:0] A_DRV_NOM_INCR = 16'h030C;
  localparam logic [15:0] A_DRV_WINDOW = 16'h0310;
  localparam logic [15:0] A_ECG_STATUS = 16'h0030;
  localparam logic [15:0] A_ECG_LAST_RR = 16'h0034;
  localparam logic [15:0] A_ECG_MEAN = 16'h0038;
  localparam logic [15:0] A_ECG_R_COUNT = 16'h003C;
  localparam logic [15:0] A_ECG_CTRL = 16'h0180;
  localparam logic [15:0] A_ECG_TOL = 16'h0184;
  localparam logic [15:0] A_ECG_REFRACT = 16'h0188;
  localparam logic [15:0] A_ECG_LOSS = 16'h018C;
  localparam logic [15:0] A_ECG_GATE = 16'h0250;
  localparam logic [15:0] A_ECG_WINDOW = 16'h0254;
  localparam logic [15:0] A_ECG_RAMP = 16'h0258;
  localparam logic [15:0] A_ECG_FLOOR = 16'h025C;
  localparam logic [15:0] A_DRV_ECG_SLOPE = 16'h0314;
  localparam logic [15:0] A_STAT_ECG_BEATS = 16'h0448;
  localparam logic [15:0] A_STAT_ECG_GATE = 16'h044C;

  localparam logic [31:0] CMD_ENABLE = 32'h01;
  localparam logic [31:0] CMD_DISABLE = 32'h02;
  localparam logic [31:0] CMD_COMMIT = 32'h04;
  localparam logic [31:0] CMD_CANCEL = 32'h08;
  localparam logic [31:0] CMD_HIST_CLEAR = 32'h10;
  localparam logic [31:0] CMD_SAFE_CLEAR = 32'h20;

  localparam int ST_ENABLED = 0;
  localparam int ST_ARMED = 1;
  localparam int ST_ATTACHED = 2;
  localparam int ST_DRAINED = 3;
  localparam int ST_VBUSY = 4;
  localparam int ST_HIST_KEPT = 6;
  localparam int ST_FIRST = 7;

  localparam int R_MIN_MAX = 0;
  localparam int R_MIN_POWER = 1;
  localparam int R_MIN_HEAT = 2;
  localparam int R_MIN_BUDGET = 3;
  localparam int R_FB_RANGE = 4;
  localparam int R_FB_POWER = 5;
  localparam int R_FB_HEAT = 6;
  localparam int R_FB_BUDGET = 7;
  localparam int R_BUDGET_LOWERED = 9;
  localparam int R_STATIC_RANGE = 10;
  localparam int R_HEAT_BELOW = 11;
  localparam int R_NOT_DRAINED = 12;
  localparam int R_ECG_FLOOR = 13;
  localparam int R_ECG_WINDOW = 14;
  localparam int R_ECG_RAMP = 15;

  localparam logic [7:0] EV_APB_REF = 8'h0A;
  localparam logic [7:0] EV_COMMIT_REF = 8'h09;
  localparam logic [7:0] EV_COMMIT_DONE = 8'h0B;
  localparam logic [7:0] EV_ENABLE_REF = 8'h0C;

  localparam int REF_UNMAPPED = 0;
  localparam int REF_READ_ONLY = 1;
  localparam int REF_STROBE = 2;
  localparam int REF_STATIC = 3;
  localparam int REF_SHADOW = 4;
  localparam int REF_COMMAND = 5;
  localparam int REF_ECG_LOCKED = 6;
  localparam int REF_ECG_INVALID = 7;

  localparam int INT_EVT_PENDING = 0;
  localparam int INT_EVT_OVERFLOW = 1;
  localparam int INT_SAFE_ENTRY = 2;
  localparam int INT_COMMIT_DONE = 3;
  localparam int INT_COMMIT_REF = 4;
  localparam int INT_ENABLE_REF = 5;

  localparam logic [31:0] VR_ENABLE = 32'h0002_0000;
  localparam logic [31:0] VR_COMMIT = 32'h0003_0000;
  localparam logic [15:0] HEAT_BELOW = 16'h0800;

  // --------------------------------------------------------------------------
  // Design under test and its surroundings
  // --------------------------------------------------------------------------
  logic         clk;
  logic         rst_n;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 15:0] paddr;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  wire  [ 31:0] prdata;
  wire          pready;
  wire          pslverr;
  wire          irq;

  wire  [ 10:0] cfg_nch;
  wire  [  3:0] cfg_nrg;
  wire  [ 12:0] cfg_nviews;
  wire  [  8:0] cfg_lookahead;
  wire          cfg_helical;
  wire          cfg_lead_last;
  wire  [  7:0] cfg_kv;
  wire  [ 15:0] cfg_ma_min;
  wire  [ 15:0] cfg_ma_max;
  wire  [ 15:0] cfg_bhc_c1;
  wire  [ 15:0] cfg_bhc_c2;
  wire  [ 15:0] cfg_bhc_c3;
  wire  [ 31:0] cfg_heat_kcool;
  wire  [ 15:0] cfg_heat_kheat;
  wire  [  5:0] cfg_heat_shift;
  wire  [ 31:0] cfg_heat_init;
  wire  [ 15:0] cfg_ack_deadline;
  wire  [  8:0] cfg_loop_latency;
  wire  [ 23:0] cfg_view_period;
  wire  [ 31:0] cfg_fit_det_floor;
  wire  [ 15:0] shd_ma_ref;
  wire  [ 15:0] shd_gamma;
  wire  [ 15:0] shd_p_ref;
  wire  [ 15:0] shd_blend;
  wire  [ 19:0] shd_organ_start;
  wire  [ 19:0] shd_organ_width;
  wire  [ 19:0] shd_organ_ramp;
  wire  [ 15:0] shd_organ_floor;
  wire  [ 31:0] shd_z_origin;
  wire  [ 31:0] shd_z_scale;
  wire  [ 15:0] shd_slew_up;
  wire  [ 15:0] shd_slew_down;
  wire  [ 31:0] shd_power_cap;
  wire  [ 31:0] shd_heat_limit;
  wire  [ 31:0] shd_budget;
  wire  [ 15:0] shd_fallback;
  wire  [ 15:0] shd_rb_tol;
  wire  [  7:0] shd_rb_count;
  wire  [ 15:0] shd_opp_weight;
  wire  [ 15:0] drv_pcap_ma;
  wire  [ 47:0] drv_heat_recip;
  wire  [ 31:0] drv_nom_incr;
  wire  [ 11:0] drv_window;
  wire          cfg_ecg_enable;
  wire  [  1:0] cfg_ecg_mcode;
  wire  [ 16:0] cfg_ecg_tol;
  wire  [ 31:0] cfg_ecg_refract;
  wire  [ 31:0] cfg_ecg_loss;
  wire          shd_ecg_gate;
  wire  [ 15:0] shd_ecg_start;
  wire  [ 15:0] shd_ecg_end;
  wire  [ 15:0] shd_ecg_ramp;
  wire  [ 15:0] shd_ecg_floor;
  wire  [ 31:0] drv_ecg_slope;
  wire          reg_enable;
  wire          cfg_load;
  wire          commit_armed;
  wire          hist_clear;
  wire          heat_init;
  wire          safe_clear;
  wire          gtab_req;
  wire          gtab_we;
  wire  [ 12:0] gtab_addr;
  wire  [ 31:0] gtab_wdata;
  logic [ 31:0] gtab_rdata;
  wire          ztab_req;
  wire          ztab_we;
  wire  [ 11:0] ztab_addr;
  wire  [ 15:0] ztab_wdata;
  logic [ 15:0] ztab_rdata;

  logic         ing_busy;
  logic [ 15:0] ing_seq_next;
  logic [ 15:0] glk_seq_next;
  logic         ang_slot;
  logic         glk_done;
  logic [ 31:0] lim_heat;
  logic [ 31:0] chk_heat;
  logic         chk_safe;
  logic [  7:0] chk_cause;
  logic [  3:0] src_valid;
  logic         rec_valid;
  logic [295:0] rec;
  logic         new_offer;
  logic         resend_offer;
  logic         cmd_tready;
  logic         ack_late;
  logic         ack_unknown;
  logic         rb_mismatch;
  logic [  7:0] src_code          [4];
  logic [ 15:0] src_seq           [4];
  logic [ 31:0] src_data          [4];
  logic [  1:0] ecg_state;
  logic         ecg_set_valid;
  logic [  3:0] ecg_hist_count;
  logic [ 31:0] ecg_last_rr;
  logic [ 31:0] ecg_mean;
  logic [ 31:0] ecg_r_count;
  logic         ecg_r_accepted;
  logic         ecg_edge_ignored;
  logic         ecg_suspend;
  logic         ecg_evt_valid;
  logic [  7:0] ecg_evt_code;
  logic [ 31:0] ecg_evt_data;

  mbt_reg #(
      .ORGAN_WINDOW_ON  (ORG),
      .ZREF_ON          (ZR),
      .OPPOSITE_ON      (OPP),
      .BEAM_HARDENING_ON(BHC),
      .READBACK_ON      (RB),
      .ECG_ON           (ECG)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .mbt_psel                 (psel),
      .mbt_penable              (penable),
      .mbt_pwrite               (pwrite),
      .mbt_paddr                (paddr),
      .mbt_pwdata               (pwdata),
      .mbt_pstrb                (pstrb),
      .mbt_pprot                (pprot),
      .mbt_prdata               (prdata),
      .mbt_pready               (pready),
      .mbt_pslverr              (pslverr),
      .mbt_irq                  (irq),
      .mbt_reg_cfg_nch          (cfg_nch),
      .mbt_reg_cfg_nrg          (cfg_nrg),
      .mbt_reg_cfg_nviews       (cfg_nviews),
      .mbt_reg_cfg_lookahead    (cfg_lookahead),
      .mbt_reg_cfg_helical      (cfg_helical),
      .mbt_reg_cfg_lead_last    (cfg_lead_last),
      .mbt_reg_cfg_kv           (cfg_kv),
      .mbt_reg_cfg_ma_min       (cfg_ma_min),
      .mbt_reg_cfg_ma_max       (cfg_ma_max),
      .mbt_reg_cfg_bhc_c1       (cfg_bhc_c1),
      .mbt_reg_cfg_bhc_c2       (cfg_bhc_c2),
      .mbt_reg_cfg_bhc_c3       (cfg_bhc_c3),
      .mbt_reg_cfg_heat_kcool   (cfg_heat_kcool),
      .mbt_reg_cfg_heat_kheat   (cfg_heat_kheat),
      .mbt_reg_cfg_heat_shift   (cfg_heat_shift),
      .mbt_reg_cfg_heat_init    (cfg_heat_init),
      .mbt_reg_cfg_ack_deadline (cfg_ack_deadline),
      .mbt_reg_cfg_loop_latency (cfg_loop_latency),
      .mbt_reg_cfg_view_period  (cfg_view_period),
      .mbt_reg_cfg_fit_det_floor(cfg_fit_det_floor),
      .mbt_reg_cfg_ecg_enable   (cfg_ecg_enable),
      .mbt_reg_cfg_ecg_mcode    (cfg_ecg_mcode),
      .mbt_reg_cfg_ecg_tol      (cfg_ecg_tol),
      .mbt_reg_cfg_ecg_refract  (cfg_ecg_refract),
      .mbt_reg_cfg_ecg_loss     (cfg_ecg_loss),
      .mbt_reg_shd_ma_ref       (shd_ma_ref),
      .mbt_reg_shd_gamma        (shd_gamma),
      .mbt_reg_shd_p_ref        (shd_p_ref),
      .mbt_reg_shd_blend        (shd_blend),
      .mbt_reg_shd_organ_start  (shd_organ_start),
      .mbt_reg_shd_organ_width  (shd_organ_width),
      .mbt_reg_shd_organ_ramp   (shd_organ_ramp),
      .mbt_reg_shd_organ_floor  (shd_organ_floor),
      .mbt_reg_shd_z_origin     (shd_z_origin),
      .mbt_reg_shd_z_scale      (shd_z_scale),
      .mbt_reg_shd_slew_up      (shd_slew_up),
      .mbt_reg_shd_slew_down    (shd_slew_down),
      .mbt_reg_shd_power_cap    (shd_power_cap),
      .mbt_reg_shd_heat_limit   (shd_heat_limit),
      .mbt_reg_shd_budget       (shd_budget),
      .mbt_reg_shd_fallback     (shd_fallback),
      .mbt_reg_shd_rb_tol       (shd_rb_tol),
      .mbt_reg_shd_rb_count     (shd_rb_count),
      .mbt_reg_shd_opp_weight   (shd_opp_weight),
      .mbt_reg_shd_ecg_gate     (shd_ecg_gate),
      .mbt_reg_shd_ecg_start    (shd_ecg_start),
      .mbt_reg_shd_ecg_end      (shd_ecg_end),
      .mbt_reg_shd_ecg_ramp     (shd_ecg_ramp),
      .mbt_reg_shd_ecg_floor    (shd_ecg_floor),
      .mbt_reg_drv_pcap_ma      (drv_pcap_ma),
      .mbt_reg_drv_heat_recip   (drv_heat_recip),
      .mbt_reg_drv_nom_incr     (drv_nom_incr),
      .mbt_reg_drv_window       (drv_window),
      .mbt_reg_drv_ecg_slope    (drv_ecg_slope),
      .mbt_reg_enable           (reg_enable),
      .mbt_reg_cfg_load         (cfg_load),
      .mbt_reg_commit_armed     (commit_armed),
      .mbt_reg_hist_clear       (hist_clear),
      .mbt_reg_heat_init        (heat_init),
      .mbt_reg_safe_clear       (safe_clear),
      .mbt_reg_gtab_req         (gtab_req),
      .mbt_reg_gtab_we          (gtab_we),
      .mbt_reg_gtab_addr        (gtab_addr),
      .mbt_reg_gtab_wdata       (gtab_wdata),
      .mbt_ing_gtab_rdata       (gtab_rdata),
      .mbt_reg_ztab_req         (ztab_req),
      .mbt_reg_ztab_we          (ztab_we),
      .mbt_reg_ztab_addr        (ztab_addr),
      .mbt_reg_ztab_wdata       (ztab_wdata),
      .mbt_zrf_ztab_rdata       (ztab_rdata),
      .mbt_ing_busy             (ing_busy),
      .mbt_ing_seq_next         (ing_seq_next),
      .mbt_glk_seq_next         (glk_seq_next),
      .mbt_ang_commit_slot      (ang_slot),
      .mbt_glk_commit_done      (glk_done),
      .mbt_lim_heat             (lim_heat),
      .mbt_chk_heat             (chk_heat),
      .mbt_chk_safe             (chk_safe),
      .mbt_chk_cause            (chk_cause),
      .mbt_chk_rec_valid        (rec_valid),
      .mbt_chk_rec              (rec),
      .mbt_glk_frame_new_offer  (new_offer),
      .mbt_glk_resend_offer     (resend_offer),
      .mbt_cmd_tready           (cmd_tready),
      .mbt_glk_ack_late         (ack_late),
      .mbt_glk_ack_unknown      (ack_unknown),
      .mbt_glk_rb_mismatch      (rb_mismatch),
      .mbt_ing_evt_valid        (src_valid[0]),
      .mbt_ing_evt_code         (src_code[0]),
      .mbt_ing_evt_seq          (src_seq[0]),
      .mbt_ing_evt_data         (src_data[0]),
      .mbt_lim_evt_valid        (src_valid[1]),
      .mbt_lim_evt_code         (src_code[1]),
      .mbt_lim_evt_seq          (src_seq[1]),
      .mbt_lim_evt_data         (src_data[1]),
      .mbt_chk_evt_valid        (src_valid[2]),
      .mbt_chk_evt_code         (src_code[2]),
      .mbt_chk_evt_seq          (src_seq[2]),
      .mbt_chk_evt_data         (src_data[2]),
      .mbt_glk_evt_valid        (src_valid[3]),
      .mbt_glk_evt_code         (src_code[3]),
      .mbt_glk_evt_seq          (src_seq[3]),
      .mbt_glk_evt_data         (src_data[3]),
      .mbt_ecg_state            (ecg_state),
      .mbt_ecg_set_valid        (ecg_set_valid),
      .mbt_ecg_hist_count       (ecg_hist_count),
      .mbt_ecg_last_rr          (ecg_last_rr),
      .mbt_ecg_mean             (ecg_mean),
      .mbt_ecg_r_count          (ecg_r_count),
      .mbt_ecg_r_accepted       (ecg_r_accepted),
      .mbt_ecg_edge_ignored     (ecg_edge_ignored),
      .mbt_ecg_suspend          (ecg_suspend),
      .mbt_ecg_evt_valid        (ecg_evt_valid),
      .mbt_ecg_evt_code         (ecg_evt_code),
      .mbt_ecg_evt_data         (ecg_evt_data)
  );

  // --------------------------------------------------------------------------
  // Clock, cycle count, watchdog
  // --------------------------------------------------------------------------
  int unsigned cyc;
  int          errors;
  string       test_name;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // cycle of the last record at the link, for the drain condition
  longint last_link_cyc = -1000;

  always @(posedge clk) begin
    if (rec_valid) last_link_cyc <= cyc;
    cyc <= cyc + 1;
    if (cyc > MAX_CYCLES) begin
      $display("FAIL watchdog: %0d cycles", cyc);
      $finish;
    end
  end

  task automatic check(input bit cond, input string what);
    if (!cond) begin
      errors++;
      $display("FAIL %s (cycle %0d)", what, cyc);
    end
  endtask

  // --------------------------------------------------------------------------
  // Drain and heat as a validation takes them
  // --------------------------------------------------------------------------
  // An ENABLE or COMMIT is decided in the cycle before it completes. The
  // validation takes the drain condition of that cycle and the heat of cycle
  // 150 counted from it.
  bit              not_drained_q;
  bit              val_not_drained;
  longint          val_decision = -1000;
  longint unsigned val_heat;

  always @(posedge clk) begin
    not_drained_q <= ing_busy || (ing_seq_next != glk_seq_next) || rec_valid ||
        (longint'(cyc) - last_link_cyc < 16);
    if (psel && penable && pready && !pslverr && pwrite && paddr[15:2] == A_CMD[15:2] &&
        (pwdata == CMD_ENABLE || pwdata == CMD_COMMIT)) begin
      val_decision    <= longint'(cyc) - 1;
      val_not_drained <= not_drained_q;
    end
    if (longint'(cyc) == val_decision + VAL_LAT - 1) begin
      val_heat <= (lim_heat > chk_heat) ? longint'(lim_heat) : longint'(chk_heat);
    end
  end

  // --------------------------------------------------------------------------
  // Table models, read data valid two cycles after the request
  // --------------------------------------------------------------------------
  logic [31:0] gmem      [8192];
  logic [15:0] zmem      [4096];
  logic [31:0] g_pipe;
  logic [15:0] z_pipe;
  logic        g_pend;
  logic        z_pend;
  int          gtab_reqs;
  int          ztab_reqs;

  always @(posedge clk) begin
    g_pend <= 1'b0;
    z_pend <= 1'b0;
    if (gtab_req) begin
      gtab_reqs <= gtab_reqs + 1;
      if (gtab_we) gmem[gtab_addr] <= gtab_wdata;
      else begin
        g_pipe <= gmem[gtab_addr];
        g_pend <= 1'b1;
      end
      gtab_rdata <= 32'hDEAD_BEEF;
    end
    if (g_pend) gtab_rdata <= g_pipe;
    if (ztab_req) begin
      ztab_reqs <= ztab_reqs + 1;
      if (ztab_we) zmem[ztab_addr] <= ztab_wdata;
      else begin
        z_pipe <= zmem[ztab_addr];
        z_pend <= 1'b1;
      end
      ztab_rdata <= 16'hBEEF;
    end
    if (z_pend) ztab_rdata <= z_pipe;
  end

  // --------------------------------------------------------------------------
  // Pulse monitors
  // --------------------------------------------------------------------------
  int n_cfg_load;
  int n_hist_clear;
  int n_heat_init;
  int n_safe_clear;
  bit load_seen_ok;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cfg_load) n_cfg_load <= n_cfg_load + 1;
      if (hist_clear) n_hist_clear <= n_hist_clear + 1;
      if (heat_init) n_heat_init <= n_heat_init + 1;
      if (safe_clear) n_safe_clear <= n_safe_clear + 1;
    end
  end

  // --------------------------------------------------------------------------
  // APB master
  // --------------------------------------------------------------------------
  // Signals are driven at the falling edge. Hooks pulse an input in the
  // setup cycle or in the first access cycle of the next transfer.
  bit                 hook_attach_access;
  bit                 hook_done_access;
  bit          [ 3:0] hook_src_setup;
  int unsigned        last_decision;

  // heat hook: -1 drives the heat in the setup cycle, 0 in the decision cycle
  int                 hook_heat_at = -2;
  logic        [31:0] hook_heat_lim;
  logic        [31:0] hook_heat_chk;

  // One driver process runs every transfer, so that the many call sites stay
  // small after Verilator inlines the tasks.
  bit                 xfer_go;
  bit                 xfer_wr;
  logic        [15:0] xfer_a;
  logic        [31:0] xfer_d;
  logic        [ 3:0] xfer_s;
  logic        [31:0] xfer_rd;
  bit                 xfer_err;
  int                 xfer_ws;
  event               xfer_done;

  initial begin : apb_driver
    xfer_go = 1'b0;
    forever begin
      wait (xfer_go);
      @(negedge clk);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = xfer_wr;
      paddr   = xfer_a;
      pwdata  = xfer_d;
      pstrb   = xfer_wr ? xfer_s : 4'h0;
      pprot   = 3'b000;
      if (hook_heat_at == -1) begin
        lim_heat = hook_heat_lim;
        chk_heat = hook_heat_chk;
      end
      for (int i = 0; i < 4; i++) begin
        if (hook_src_setup[i]) begin
          src_valid[i] = 1'b1;
          src_code[i]  = 8'h10 * 8'(i + 1) + 8'h0F;
          src_seq[i]   = 16'hA000;
          src_data[i]  = 32'h5EED_0000 + i;
        end
      end
      @(negedge clk);
      if (hook_src_setup != 4'h0) src_valid = 4'h0;
      penable = 1'b1;
      xfer_ws = 0;
      if (hook_attach_access) ang_slot = 1'b1;
      if (hook_done_access) glk_done = 1'b1;
      if (hook_heat_at == 0) begin
        lim_heat = hook_heat_lim;
        chk_heat = hook_heat_chk;
      end
      last_decision = cyc + 1;
      while (!pready) begin
        xfer_ws++;
        @(negedge clk);
        if (hook_attach_access) ang_slot = 1'b0;
        if (hook_done_access) glk_done = 1'b0;
        if (xfer_ws > 64) begin
          $display("FAIL APB transfer never completed at 0x%04h", xfer_a);
          $finish;
        end
      end
      xfer_rd  = prdata;
      xfer_err = pslverr;
      @(posedge clk);
      psel    <= 1'b0;
      penable <= 1'b0;
      hook_attach_access = 1'b0;
      hook_done_access   = 1'b0;
      hook_src_setup     = 4'h0;
      hook_heat_at       = -2;
      xfer_go            = 1'b0;
      ->xfer_done;
    end
  end

  task automatic apb(input bit wr, input logic [15:0] a, input logic [31:0] d, input logic [3:0] s,
                     output logic [31:0] rd, output bit err, output int ws);
    xfer_wr = wr;
    xfer_a  = a;
    xfer_d  = d;
    xfer_s  = s;
    xfer_go = 1'b1;
    @(xfer_done);
    rd  = xfer_rd;
    err = xfer_err;
    ws  = xfer_ws;
  endtask

  function automatic logic [31:0] own_apb_data(input int code, input bit w, input logic [15:0] a);
    return (32'(code) << 17) | (32'(w) << 16) | 32'(a);
  endfunction

  // The composite operations run in one service process for the same reason
  // as the driver above.
  typedef enum int {
    OP_WR,
    OP_RD,
    OP_POP,
    OP_EXPECT_EVENT,
    OP_EXPECT_REFUSED
  } op_t;

  bit           svc_go;
  op_t          svc_op;
  bit           svc_w;
  logic  [15:0] svc_a;
  logic  [31:0] svc_d;
  logic  [ 3:0] svc_s;
  int           svc_code;
  logic  [ 7:0] svc_evt_code;
  string        svc_what;
  logic  [31:0] svc_rd;
  bit           svc_valid;
  logic  [ 7:0] svc_c;
  logic  [15:0] svc_seq;
  event         svc_done;

  task automatic svc_pop();
    logic [31:0] head;
    bit err;
    int ws;
    apb(1'b0, A_EVT_HEAD, 32'h0, 4'h0, head, err, ws);
    check(!err, "EVT_HEAD read refused");
    svc_valid = head[31];
    svc_c     = head[7:0];
    svc_seq   = head[23:8];
    svc_rd    = 32'h0;
    if (svc_valid) begin
      apb(1'b0, A_EVT_DATA, 32'h0, 4'h0, svc_rd, err, ws);
      check(!err, "EVT_DATA read refused");
    end
  endtask

  task automatic svc_expect_event(input logic [7:0] code, input logic [31:0] data);
    svc_pop();
    check(svc_valid, {svc_what, ": no event"});
    if (svc_valid) begin
      check(svc_c == code, $sformatf("%s: event code %02h, expected %02h", svc_what, svc_c, code));
      check(svc_rd == data, $sformatf("%s: event data %08h, expected %08h", svc_what, svc_rd, data
            ));
      check(svc_seq == ing_seq_next, $sformatf("%s: event seq %04h", svc_what, svc_seq));
    end
  endtask

  initial begin : service
    logic [31:0] r;
    bit err;
    int ws;
    svc_go = 1'b0;
    forever begin
      wait (svc_go);
      case (svc_op)
        OP_WR: begin
          apb(1'b1, svc_a, svc_d, 4'hF, r, err, ws);
          check(!err, $sformatf("write 0x%04h refused", svc_a));
        end
        OP_RD: begin
          apb(1'b0, svc_a, 32'h0, 4'h0, svc_rd, err, ws);
          check(!err, $sformatf("read 0x%04h refused", svc_a));
        end
        OP_POP: svc_pop();
        OP_EXPECT_EVENT: svc_expect_event(svc_evt_code, svc_d);
        default: begin
          apb(svc_w, svc_a, svc_d, svc_s, r, err, ws);
          check(err, {svc_what, ": not refused"});
          check(r == 32'h0, {svc_what, ": read data not zero"});
          check(ws == 1, $sformatf("%s: %0d wait states", svc_what, ws));
          svc_expect_event(EV_APB_REF, own_apb_data(svc_code, svc_w, svc_a));
        end
      endcase
      svc_go = 1'b0;
      ->svc_done;
    end
  end

  task automatic wr(input logic [15:0] a, input logic [31:0] d);
    svc_op = OP_WR;
    svc_a  = a;
    svc_d  = d;
    svc_go = 1'b1;
    @(svc_done);
  endtask

  task automatic rd(input logic [15:0] a, output logic [31:0] d);
    svc_op = OP_RD;
    svc_a  = a;
    svc_go = 1'b1;
    @(svc_done);
    d = svc_rd;
  endtask

  // pop one event, returns valid
  task automatic pop(output bit valid, output logic [7:0] code, output logic [15:0] seq,
                     output logic [31:0] data);
    svc_op = OP_POP;
    svc_go = 1'b1;
    @(svc_done);
    valid = svc_valid;
    code  = svc_c;
    seq   = svc_seq;
    data  = svc_rd;
  endtask

  task automatic expect_event(input logic [7:0] code, input logic [31:0] data, input string what);
    svc_op       = OP_EXPECT_EVENT;
    svc_evt_code = code;
    svc_d        = data;
    svc_what     = what;
    svc_go       = 1'b1;
    @(svc_done);
  endtask

  task automatic drain_events();
    bit v;
    logic [7:0] c;
    logic [15:0] sq;
    logic [31:0] dd;
    v = 1'b1;
    while (v) pop(v, c, sq, dd);
  endtask

  // refused access: PSLVERR, zero read data, event with the refusal code
  task automatic expect_refused(input bit w, input logic [15:0] a, input logic [31:0] d,
                                input logic [3:0] s, input int code, input string what);
    svc_op   = OP_EXPECT_REFUSED;
    svc_w    = w;
    svc_a    = a;
    svc_d    = d;
    svc_s    = s;
    svc_code = code;
    svc_what = what;
    svc_go   = 1'b1;
    @(svc_done);
  endtask

  task automatic idle(input int n);
    repeat (n) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Reference model of the register set and the history
  // --------------------------------------------------------------------------
  typedef struct {
    logic [10:0] nch;
    logic [3:0]  nrg;
    logic [12:0] nviews;
    logic [8:0]  lookahead;
    logic [1:0]  kv_sel;
    logic [7:0]  kv[4];
    logic [15:0] kmin[4];
    logic [15:0] kmax[4];
    logic [31:0] kcool;
    logic [15:0] kheat;
    logic [5:0]  shift;
    logic [31:0] heat_init;
    logic [15:0] ack;
    logic [23:0] period;
    logic [31:0] pcap;
    logic [31:0] heat_limit;
    logic [31:0] budget;
    logic [15:0] fallback;
    bit          ecg_en;
    logic [1:0]  ecg_mcode;
    logic [16:0] ecg_tol;
    logic [31:0] ecg_refract;
    logic [31:0] ecg_loss;
    bit          ecg_gate;
    logic [15:0] ecg_start;
    logic [15:0] ecg_stop;
    logic [15:0] ecg_ramp;
    logic [15:0] ecg_floor;
  } set_t;

  set_t m;
  bit m_first;
  bit m_kept;
  logic [31:0] m_hist_budget;
  logic [31:0] m_limit_in_force;
  logic [12:0] m_last_n;
  logic [7:0] m_last_kv;
  logic [15:0] m_last_min;
  logic [15:0] m_last_max;
  int m_commits;
  bit m_attached;

  function automatic void model_reset();
    m_first = 1'b1;
    m_kept = 1'b0;
    m_hist_budget = 0;
    m_limit_in_force = 0;
    m_last_n = 0;
    m_last_kv = 0;
    m_last_min = 0;
    m_last_max = 0;
    m_commits = 0;
    m_attached = 1'b0;
  endfunction

  // an attached commit raises the history budget and sets the limit in force
  function automatic void model_attached();
    m_hist_budget = m.budget;
    m_limit_in_force = m.heat_limit;
    m_attached = 1'b1;
  endfunction

  function automatic bit model_changed();
    return m_first || (m.nviews != m_last_n) || (m.kv[m.kv_sel] != m_last_kv) ||
        (m.kmin[m.kv_sel] != m_last_min) || (m.kmax[m.kv_sel] != m_last_max);
  endfunction

  // heat margin of a commit validation, registers 11.6.2
  function automatic longint unsigned model_margin();
    longint unsigned kv, mx;
    kv = m.kv[m.kv_sel];
    mx = m.kmax[m.kv_sel];
    return HEAT_RECORDS * ((kv * mx * longint'(m.kheat)) >> m.shift);
  endfunction

  function automatic longint unsigned heat_now();
    return (lim_heat > chk_heat) ? longint'(lim_heat) : longint'(chk_heat);
  endfunction

  // heat is the larger heat of limiter and checker in the check cycle
  function automatic logic [15:0] model_reasons(input bit commit, input bit not_drained,
                                                input longint unsigned heat);
    logic [15:0] r;
    longint unsigned kv, mn, mx, fb, n, heat_min, heat_fb, cool, present;
    bit static_bad;
    kv = m.kv[m.kv_sel];
    mn = m.kmin[m.kv_sel];
    mx = m.kmax[m.kv_sel];
    fb = m.fallback;
    n = m.nviews;
    heat_min = (kv * mn * m.kheat) >> m.shift;
    heat_fb = (kv * fb * m.kheat) >> m.shift;
    cool = (longint'(m.heat_limit) * longint'(m.kcool)) >> 32;
    present = m_first ? m.heat_init : heat;
    static_bad = (m.nch < 16) || (m.nch > 1024) || (m.nrg < 1) || (m.nrg > 8) ||
        (m.nch * m.nrg > 8192) || (n < 600) || (n > 4800) || (n % 2 != 0) ||
        (m.lookahead < 1) || (m.lookahead > 256) || (kv == 0) || (m.kheat == 0) ||
        (m.ack == 0) || (m.period < 21);
    r = 16'h0;
    r[R_MIN_MAX] = mn > mx;
    r[R_MIN_POWER] = kv * mn > m.pcap;
    r[R_MIN_HEAT] = heat_min > cool;
    r[R_MIN_BUDGET] = n * mn > m.budget;
    r[R_FB_RANGE] = (fb < mn) || (fb > mx);
    r[R_FB_POWER] = kv * fb > m.pcap;
    r[R_FB_HEAT] = heat_fb > cool;
    r[R_FB_BUDGET] = n * fb > m.budget;
    if (commit) r[R_BUDGET_LOWERED] = m.budget < m_hist_budget;
    else r[R_BUDGET_LOWERED] = m_kept && !model_changed() && (m.budget < m_hist_budget);
    r[R_STATIC_RANGE] = !commit && static_bad;
    if (commit) begin
      r[R_HEAT_BELOW] = (m.heat_limit < m_limit_in_force) &&
          (present + model_margin() > longint'(m.heat_limit));
    end else begin
      r[R_HEAT_BELOW] = present > longint'(m.heat_limit);
    end
    r[R_NOT_DRAINED]  = !commit && not_drained;
    if (ECG != 0 && m.ecg_en && m.ecg_gate) begin
      r[R_ECG_FLOOR]  = m.ecg_floor > 16'h8000;
      r[R_ECG_WINDOW] = m.ecg_start == m.ecg_stop;
      r[R_ECG_RAMP]   = 2 * int'(m.ecg_ramp) > 65536 - int'(16'(m.ecg_stop - m.ecg_start));
    end
    return r;
  endfunction

  function automatic logic [15:0] model_pcap_ma();
    longint unsigned q;
    q = longint'(m.pcap) / longint'(m.kv[m.kv_sel]);
    return (q > 65535) ? 16'hFFFF : 16'(q);
  endfunction

  function automatic logic [47:0] model_recip();
    return 48'((64'd1 << 40) / (longint'(m.kv[m.kv_sel]) * longint'(m.kheat)));
  endfunction

  // an enable that passed loads the set and keeps the history
  function automatic void model_enabled();
    m_first = 1'b0;
    m_kept = 1'b1;
    m_hist_budget = m.budget;
    m_limit_in_force = m.heat_limit;
    m_last_n = m.nviews;
    m_last_kv = m.kv[m.kv_sel];
    m_last_min = m.kmin[m.kv_sel];
    m_last_max = m.kmax[m.kv_sel];
  endfunction

  function automatic logic [31:0] model_incr();
    return 32'((64'd1 << 32) / longint'(m.nviews));
  endfunction

  // ECG ramp slope, registers 11.6.2, zero for a floor at or above 1.0
  function automatic logic [31:0] model_slope();
    longint unsigned k;
    if (ECG == 0 || m.ecg_ramp == 0 || m.ecg_floor >= 16'h8000) return 32'h0;
    k = ((64'd32768 - longint'(m.ecg_floor)) << 16) / longint'(m.ecg_ramp);
    return 32'(k);
  endfunction

  // the static values that let the ECG enable go on, section 10.11.12
  function automatic bit ecg_statics_valid(input logic [16:0] tol, input logic [31:0] refract,
                                           input logic [31:0] loss);
    return (tol != 0) && (tol < 17'h10000) && (refract >= 64) && (refract < loss);
  endfunction

  function automatic logic [11:0] model_window();
    return 12'(m.nviews / 2);
  endfunction

  // write the whole model set to the design
  task automatic load_set();
    wr(A_GEOMETRY, {12'd0, m.nrg, 5'd0, m.nch});
    wr(A_NVIEWS, 32'(m.nviews));
    wr(A_LOOKAHEAD, 32'(m.lookahead));
    wr(A_KV_SEL, 32'(m.kv_sel));
    for (int i = 0; i < 4; i++) begin
      wr(A_KV0 + 16'(8 * i), 32'(m.kv[i]));
      wr(A_KV0_LIMITS + 16'(8 * i), {m.kmax[i], m.kmin[i]});
    end
    wr(A_HEAT_KCOOL, m.kcool);
    wr(A_HEAT_KHEAT, 32'(m.kheat));
    wr(A_HEAT_SHIFT, 32'(m.shift));
    wr(A_HEAT_INIT, m.heat_init);
    wr(A_ACK_DEADLINE, 32'(m.ack));
    wr(A_VIEW_PERIOD, 32'(m.period));
    load_shadow();
  endtask

  task automatic load_shadow();
    wr(A_POWER_CAP, m.pcap);
    wr(A_HEAT_LIMIT, m.heat_limit);
    wr(A_BUDGET, m.budget);
    wr(A_FALLBACK, 32'(m.fallback));
  endtask

  function automatic void baseline();
    m.nch = 64;
    m.nrg = 4;
    m.nviews = 1200;
    m.lookahead = 8;
    m.kv_sel = 0;
    m.kv[0] = 120;
    m.kmin[0] = 320;
    m.kmax[0] = 12800;
    m.kv[1] = 100;
    m.kmin[1] = 320;
    m.kmax[1] = 12800;
    m.kv[2] = 80;
    m.kmin[2] = 160;
    m.kmax[2] = 8000;
    m.kv[3] = 140;
    m.kmin[3] = 400;
    m.kmax[3] = 9600;
    m.kcool = 32'd4294967;
    m.kheat = 1000;
    m.shift = 10;
    m.heat_init = 1000;
    m.ack = 100;
    m.period = 1000;
    m.pcap = 2000000;
    m.heat_limit = 32'h4000_0000;
    m.budget = 5000000;
    m.fallback = 1600;
    m.ecg_en = 1'b0;
    m.ecg_mcode = 2'd0;
    m.ecg_tol = 17'd0;
    m.ecg_refract = 32'd0;
    m.ecg_loss = 32'd0;
    m.ecg_gate = 1'b0;
    m.ecg_start = 16'd0;
    m.ecg_stop = 16'd0;
    m.ecg_ramp = 16'd0;
    m.ecg_floor = 16'd0;
  endfunction

  // wait for the end of a validation
  task automatic wait_valid();
    logic [31:0] st;
    st = 32'h10;
    while (st[ST_VBUSY]) rd(A_STATUS, st);
  endtask

  function automatic bit env_not_drained();
    return ing_busy || (ing_seq_next != glk_seq_next) || m_attached ||
        (longint'(cyc) - last_link_cyc < 16);
  endfunction

  // enable through the design and check the outcome against the model
  task automatic run_enable(input string what, output bit passed);
    logic [15:0] exp;
    logic [31:0] vr, st;
    bit changed, first;
    int loads, clears, inits;
    changed = model_changed();
    first = m_first;
    loads = n_cfg_load;
    clears = n_hist_clear;
    inits = n_heat_init;
    wr(A_CMD, CMD_ENABLE);
    wait_valid();
    exp = model_reasons(1'b0, val_not_drained || m_attached, val_heat);
    rd(A_VAL_RESULT, vr);
    check(vr == {14'd0, 1'b1, 1'b0, exp}, $sformatf(
          "%s: VAL_RESULT %08h, expected reasons %04h", what, vr, exp));
    rd(A_STATUS, st);
    passed = (exp == 16'h0);
    check(st[ST_ENABLED] == passed, {what, ": enable state"});
    check(n_cfg_load == loads + (passed ? 1 : 0), {what, ": cfg_load pulses"});
    check(n_hist_clear == clears + ((passed && changed) ? 1 : 0), {what, ": hist_clear pulses"});
    check(n_heat_init == inits + ((passed && first) ? 1 : 0), {what, ": heat_init pulses"});
    if (passed) begin
      check(drv_pcap_ma == model_pcap_ma(), {what, ": pcap_ma"});
      check(drv_heat_recip == model_recip(), {what, ": heat recip"});
      check(drv_nom_incr == model_incr(), {what, ": nominal increment"});
      check(drv_window == model_window(), {what, ": window"});
      check(drv_ecg_slope == model_slope(), $sformatf(
            "%s: ECG slope %08h, expected %08h", what, drv_ecg_slope, model_slope()));
      model_enabled();
    end else begin
      expect_event(EV_ENABLE_REF, {16'h0, exp}, {what, ": refusal event"});
    end
  endtask

  task automatic run_commit(input string what, output bit passed);
    logic [15:0] exp;
    logic [31:0] vr, st;
    wr(A_CMD, CMD_COMMIT);
    wait_valid();
    exp = model_reasons(1'b1, 1'b0, val_heat);
    rd(A_VAL_RESULT, vr);
    check(vr == {14'd0, 1'b1, 1'b1, exp}, $sformatf(
          "%s: VAL_RESULT %08h, expected reasons %04h", what, vr, exp));
    rd(A_STATUS, st);
    passed = (exp == 16'h0);
    check(st[ST_ARMED] == passed, {what, ": armed state"});
    if (passed) begin
      check(drv_pcap_ma == model_pcap_ma(), {what, ": pcap_ma"});
      check(drv_heat_recip == model_recip(), {what, ": heat recip"});
      check(drv_ecg_slope == model_slope(), $sformatf(
            "%s: ECG slope %08h, expected %08h", what, drv_ecg_slope, model_slope()));
    end else begin
      expect_event(EV_COMMIT_REF, {16'h0, exp}, {what, ": refusal event"});
    end
  endtask

  // validations run in their own process to keep the call sites small
  bit    val_go;
  bit    val_is_commit;
  string val_what;
  bit    val_passed;
  event  val_done_ev;

  initial begin : validator
    val_go = 1'b0;
    forever begin
      wait (val_go);
      if (val_is_commit) run_commit(val_what, val_passed);
      else run_enable(val_what, val_passed);
      val_go = 1'b0;
      ->val_done_ev;
    end
  end

  task automatic do_enable(input string what, output bit passed);
    val_is_commit = 1'b0;
    val_what      = what;
    val_go        = 1'b1;
    @(val_done_ev);
    passed = val_passed;
  endtask

  task automatic do_commit(input string what, output bit passed);
    val_is_commit = 1'b1;
    val_what      = what;
    val_go        = 1'b1;
    @(val_done_ev);
    passed = val_passed;
  endtask

  task automatic disable_block();
    wr(A_CMD, CMD_DISABLE);
  endtask

  // attach in the next cycle and complete later, as angle and link do
  task automatic attach_now();
    @(negedge clk);
    check(commit_armed, "attach while not armed");
    ang_slot = 1'b1;
    @(negedge clk);
    ang_slot = 1'b0;
    model_attached();
  endtask

  task automatic complete_now();
    @(negedge clk);
    glk_done = 1'b1;
    @(negedge clk);
    glk_done = 1'b0;
    m_commits++;
    m_attached = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  task automatic env_reset();
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = 16'h0;
    pwdata       = 32'h0;
    pstrb        = 4'h0;
    pprot        = 3'h0;
    ing_busy     = 1'b0;
    ing_seq_next = 16'h0123;
    glk_seq_next = 16'h0123;
    ang_slot     = 1'b0;
    glk_done     = 1'b0;
    lim_heat     = 32'h0;
    chk_heat     = 32'h0;
    chk_safe     = 1'b1;
    chk_cause    = 8'h40;
    src_valid    = 4'h0;
    rec_valid    = 1'b0;
    rec          = '0;
    new_offer    = 1'b0;
    resend_offer = 1'b0;
    cmd_tready   = 1'b1;
    ack_late     = 1'b0;
    ack_unknown  = 1'b0;
    rb_mismatch  = 1'b0;
    ecg_state        = 2'd0;
    ecg_set_valid    = 1'b0;
    ecg_hist_count   = 4'd0;
    ecg_last_rr      = 32'd0;
    ecg_mean         = 32'd0;
    ecg_r_count      = 32'd0;
    ecg_r_accepted   = 1'b0;
    ecg_edge_ignored = 1'b0;
    ecg_suspend      = 1'b0;
    ecg_evt_valid    = 1'b0;
    ecg_evt_code     = 8'h0;
    ecg_evt_data     = 32'h0;
    for (int i = 0; i < 4; i++) begin
      src_code[i] = 8'h0;
      src_seq[i]  = 16'h0;
      src_data[i] = 32'h0;
    end
    hook_attach_access = 1'b0;
    hook_done_access   = 1'b0;
    hook_src_setup     = 4'h0;
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(!pready, "PREADY high during reset");
    rst_n = 1'b1;
    model_reset();
  endtask

  // ==========================================================================
  // Test: APB protocol, map and refusals
  // ==========================================================================
  typedef struct {
    logic [15:0] a;
    logic [31:0] mask;
    bit          on;
    bit          is_static;
  } rw_t;

  rw_t rw_list[$];

  function automatic void build_rw_list();
    rw_list = {};
    rw_list.push_back('{A_GEOMETRY, 32'h000F_07FF, 1, 1});
    rw_list.push_back('{A_NVIEWS, 32'h1FFF, 1, 1});
    rw_list.push_back('{A_LOOKAHEAD, 32'h1FF, 1, 1});
    rw_list.push_back('{A_SCAN_MODE, 32'h3, 1, 1});
    rw_list.push_back('{A_KV_SEL, 32'h3, 1, 1});
    for (int i = 0; i < 4; i++) begin
      rw_list.push_back('{A_KV0 + 16'(8 * i), 32'hFF, 1, 1});
      rw_list.push_back('{A_KV0_LIMITS + 16'(8 * i), 32'hFFFF_FFFF, 1, 1});
    end
    rw_list.push_back('{A_BHC_C1, 32'hFFFF, BHC != 0, 1});
    rw_list.push_back('{A_BHC_C2, 32'hFFFF, BHC != 0, 1});
    rw_list.push_back('{A_BHC_C3, 32'hFFFF, BHC != 0, 1});
    rw_list.push_back('{A_HEAT_KCOOL, 32'hFFFF_FFFF, 1, 1});
    rw_list.push_back('{A_HEAT_KHEAT, 32'hFFFF, 1, 1});
    rw_list.push_back('{A_HEAT_SHIFT, 32'h3F, 1, 1});
    rw_list.push_back('{A_HEAT_INIT, 32'hFFFF_FFFF, 1, 1});
    rw_list.push_back('{A_ACK_DEADLINE, 32'hFFFF, 1, 1});
    rw_list.push_back('{A_LOOP_LATENCY, 32'h1FF, RB != 0, 1});
    rw_list.push_back('{A_VIEW_PERIOD, 32'hFF_FFFF, 1, 1});
    rw_list.push_back('{A_FIT_DET_FLOOR, 32'hFFFF_FFFF, 1, 1});
    rw_list.push_back('{A_MA_REF, 32'hFFFF, 1, 0});
    rw_list.push_back('{A_GAMMA, 32'hFFFF, 1, 0});
    rw_list.push_back('{A_P_REF, 32'hFFFF, 1, 0});
    rw_list.push_back('{A_BLEND, 32'hFFFF, OPP != 0, 0});
    rw_list.push_back('{A_ORGAN_START, 32'hF_FFFF, ORG != 0, 0});
    rw_list.push_back('{A_ORGAN_WIDTH, 32'hF_FFFF, ORG != 0, 0});
    rw_list.push_back('{A_ORGAN_RAMP, 32'hF_FFFF, ORG != 0, 0});
    rw_list.push_back('{A_ORGAN_FLOOR, 32'hFFFF, ORG != 0, 0});
    rw_list.push_back('{A_Z_ORIGIN, 32'hFFFF_FFFF, ZR != 0, 0});
    rw_list.push_back('{A_Z_SCALE, 32'hFFFF_FFFF, ZR != 0, 0});
    rw_list.push_back('{A_SLEW_UP, 32'hFFFF, 1, 0});
    rw_list.push_back('{A_SLEW_DOWN, 32'hFFFF, 1, 0});
    rw_list.push_back('{A_POWER_CAP, 32'hFFFF_FFFF, 1, 0});
    rw_list.push_back('{A_HEAT_LIMIT, 32'hFFFF_FFFF, 1, 0});
    rw_list.push_back('{A_BUDGET, 32'hFFFF_FFFF, 1, 0});
    rw_list.push_back('{A_FALLBACK, 32'hFFFF, 1, 0});
    rw_list.push_back('{A_RB_TOL, 32'hFFFF, RB != 0, 0});
    rw_list.push_back('{A_RB_COUNT, 32'hFF, RB != 0, 0});
    rw_list.push_back('{A_OPP_WEIGHT, 32'hFFFF, OPP != 0, 0});
  endfunction

  logic [15:0] ro_list[] = '{
      A_FEATURE,
      A_STATUS,
      A_VAL_RESULT,
      A_SEQ,
      A_HEAT_LIM,
      A_HEAT_CHK,
      A_COMMIT_COUNT,
      A_EVT_STATUS,
      A_EVT_HEAD,
      A_EVT_DATA,
      A_EVT_DROPS,
      A_DRV_PCAP_MA,
      A_DRV_RECIP_LO,
      A_DRV_RECIP_HI,
      A_DRV_NOM_INCR,
      A_DRV_WINDOW
  };

  task automatic test_apb();
    logic [31:0] r, v, exp;
    bit err;
    int ws;
    int unsigned t0;
    bit passed;

    build_rw_list();

    // reset values and the feature register
    rd(A_FEATURE, r);
    exp = FEATURE_WORD;
    check(r == exp, $sformatf("FEATURE %08h, expected %08h", r, exp));
    foreach (rw_list[i]) begin
      rd(rw_list[i].a, r);
      check(r == 32'h0, $sformatf("reset value of 0x%04h is %08h", rw_list[i].a, r));
    end
    rd(A_STATUS, r);
    check(r == {16'h0, chk_cause, 8'h80 | 8'h20 | 8'h08}, $sformatf("reset STATUS %08h", r));
    rd(A_CMD, r);
    check(r == 32'h0, "CMD reads zero");

    // write and read back every RW register, feature registers stay zero
    foreach (rw_list[i]) begin
      v = $urandom();
      wr(rw_list[i].a, v);
      rd(rw_list[i].a, r);
      exp = rw_list[i].on ? (v & rw_list[i].mask) : 32'h0;
      check(r == exp, $sformatf("readback 0x%04h: %08h, expected %08h", rw_list[i].a, r, exp));
    end
    wr(A_KV_SEL, 2);
    wr(A_KV0 + 16, 32'h77);
    wr(A_KV0_LIMITS + 16, 32'h1234_0567);
    check(cfg_kv == 8'h77 && cfg_ma_min == 16'h0567 && cfg_ma_max == 16'h1234, "active kV entry");
    wr(A_KV_SEL, 0);
    rd(A_KV0, r);
    check(cfg_kv == r[7:0], "kV select back to entry 0");
    if (BHC == 0) check(cfg_bhc_c1 == 0 && cfg_bhc_c2 == 0 && cfg_bhc_c3 == 0, "bhc outputs zero");
    if (ZR == 0) check(shd_z_origin == 0 && shd_z_scale == 0, "z outputs zero");
    if (RB == 0)
      check(cfg_loop_latency == 0 && shd_rb_tol == 0 && shd_rb_count == 0, "readback outputs zero");
    if (ORG == 0) check(shd_organ_start == 0 && shd_organ_floor == 0, "organ outputs zero");
    if (OPP == 0) check(shd_blend == 0 && shd_opp_weight == 0, "opposite-view outputs zero");

    // wait states of register accesses
    apb(1'b0, A_NVIEWS, 0, 0, r, err, ws);
    check(ws == 1 && !err, $sformatf("register read %0d wait states", ws));
    apb(1'b1, A_NVIEWS, 1200, 4'hF, r, err, ws);
    check(ws == 1 && !err, $sformatf("register write %0d wait states", ws));

    // back-to-back transfers take three cycles each
    t0 = cyc;
    for (int i = 0; i < 8; i++) apb(1'b1, A_MA_REF, 32'(i), 4'hF, r, err, ws);
    check(cyc - t0 == 24, $sformatf("8 back-to-back writes took %0d cycles", cyc - t0));
    rd(A_MA_REF, r);
    check(r == 7, "last back-to-back write");

    // table windows
    for (int i = 0; i < 16; i++) begin
      apb(1'b1, 16'h8000 + 16'(4 * (i * 511 % 8192)), 32'hC000_0000 + 32'(i), 4'hF, r, err, ws);
      check(!err && ws == 1, $sformatf("gain table write, %0d wait states", ws));
    end
    for (int i = 0; i < 16; i++) begin
      apb(1'b0, 16'h8000 + 16'(4 * (i * 511 % 8192)), 0, 0, r, err, ws);
      check(!err && ws == TAB_RD_LAT + 2, $sformatf("gain table read, %0d wait states", ws));
      check(r == 32'hC000_0000 + 32'(i), $sformatf("gain table entry %0d: %08h", i, r));
    end
    apb(1'b1, 16'hFFFC, 32'hFFFF_FFFF, 4'hF, r, err, ws);
    apb(1'b0, 16'hFFFC, 0, 0, r, err, ws);
    check(r == 32'hFFFF_FFFF && gmem[8191] == 32'hFFFF_FFFF, "last gain entry");
    if (ZR != 0) begin
      for (int i = 0; i < 8; i++) begin
        apb(1'b1, 16'h4000 + 16'(4 * (i * 585)), 32'hABCD_0000 + 32'(i * 3), 4'hF, r, err, ws);
        check(!err && ws == 1, "z table write");
      end
      for (int i = 0; i < 8; i++) begin
        apb(1'b0, 16'h4000 + 16'(4 * (i * 585)), 0, 0, r, err, ws);
        check(!err && ws == TAB_RD_LAT + 2, "z table read wait states");
        check(r == 32'(i * 3), $sformatf("z table entry %0d: %08h", i, r));
      end
    end else begin
      expect_refused(1'b1, 16'h4000, 32'h1, 4'hF, REF_UNMAPPED, "z window left out, write");
      expect_refused(1'b0, 16'h7FFC, 32'h0, 4'h0, REF_UNMAPPED, "z window left out, read");
      check(ztab_reqs == 0, "no z request when left out");
    end

    // unmapped addresses
    expect_refused(1'b0, 16'h0FFC, 0, 0, REF_UNMAPPED, "unmapped read 0x0FFC");
    expect_refused(1'b1, 16'h0400, 1, 4'hF, REF_READ_ONLY, "statistics register write");
    expect_refused(1'b0, 16'h0450, 0, 0, REF_UNMAPPED, "statistics range read past the map");
    expect_refused(1'b0, 16'h04FC, 0, 0, REF_UNMAPPED, "statistics range read");
    expect_refused(1'b1, 16'h1000, 1, 4'hF, REF_UNMAPPED, "gap write 0x1000");
    expect_refused(1'b0, 16'h3FFC, 0, 0, REF_UNMAPPED, "gap read 0x3FFC");
    expect_refused(1'b1, 16'h0028, 1, 4'hF, REF_UNMAPPED, "hole write 0x0028");

    // read-only registers
    foreach (ro_list[i]) begin
      rd(ro_list[i], v);
      expect_refused(1'b1, ro_list[i], 32'hFFFF_FFFF, 4'hF, REF_READ_ONLY, $sformatf(
                     "read-only 0x%04h", ro_list[i]));
      if (ro_list[i] != A_EVT_HEAD && ro_list[i] != A_EVT_STATUS && ro_list[i] != A_EVT_DATA) begin
        rd(ro_list[i], r);
        check(r == v, $sformatf("read-only 0x%04h changed", ro_list[i]));
      end
    end

    // partial strobes
    wr(A_BUDGET, 32'h1111_1111);
    expect_refused(1'b1, A_BUDGET, 32'h2222_2222, 4'h7, REF_STROBE, "strobe 0111");
    expect_refused(1'b1, A_BUDGET, 32'h2222_2222, 4'h0, REF_STROBE, "strobe 0000");
    expect_refused(1'b1, A_NVIEWS, 32'h2222_2222, 4'h1, REF_STROBE, "strobe 0001 static");
    expect_refused(1'b1, A_CMD, CMD_SAFE_CLEAR, 4'hE, REF_STROBE, "strobe command");
    expect_refused(1'b1, 16'h8000, 32'h0, 4'h3, REF_STROBE, "strobe table");
    rd(A_BUDGET, r);
    check(r == 32'h1111_1111, "strobe-refused write changed the register");
    rd(A_FEATURE, r);
    apb(1'b0, A_FEATURE, 0, 4'h0, r, err, ws);
    check(!err, "read with zero strobe");

    // command format
    expect_refused(1'b1, A_CMD, 32'h0, 4'hF, REF_COMMAND, "command without a bit");
    expect_refused(1'b1, A_CMD, 32'h3, 4'hF, REF_COMMAND, "command with two bits");
    expect_refused(1'b1, A_CMD, CMD_COMMIT, 4'hF, REF_COMMAND, "commit while disabled");
    expect_refused(1'b1, A_CMD, CMD_CANCEL, 4'hF, REF_COMMAND, "cancel while not armed");

    // static and table locks while not drained
    ing_busy = 1'b1;
    expect_refused(1'b1, A_NVIEWS, 1200, 4'hF, REF_STATIC, "static write, ingest busy");
    expect_refused(1'b0, 16'h8000, 0, 0, REF_STATIC, "table read, ingest busy");
    expect_refused(1'b1, A_CMD, CMD_HIST_CLEAR, 4'hF, REF_COMMAND, "history clear, ingest busy");
    rd(A_NVIEWS, r);
    check(r == 1200, "static register readable while locked");
    ing_busy = 1'b0;
    glk_seq_next = ing_seq_next - 1;
    expect_refused(1'b1, A_HEAT_INIT, 5, 4'hF, REF_STATIC, "static write, record in flight");
    if (ZR != 0) expect_refused(1'b1, 16'h4000, 0, 4'hF, REF_STATIC, "z write, record in flight");
    rd(A_STATUS, r);
    check(!r[ST_DRAINED], "DRAINED low with a record in flight");
    glk_seq_next = ing_seq_next;
    wr(A_CMD, CMD_HIST_CLEAR);
    rd(A_STATUS, r);
    check(r[ST_DRAINED], "DRAINED high");

    // locks while enabled and during validation
    baseline();
    load_set();
    wr(A_CMD, CMD_ENABLE);
    expect_refused(1'b1, A_NVIEWS, 1200, 4'hF, REF_STATIC, "static write during validation");
    expect_refused(1'b1, A_BUDGET, 1, 4'hF, REF_SHADOW, "shadow write during validation");
    expect_refused(1'b0, 16'h8000, 0, 0, REF_STATIC, "table read during validation");
    expect_refused(1'b1, A_CMD, CMD_ENABLE, 4'hF, REF_COMMAND, "enable during validation");
    expect_refused(1'b1, A_CMD, CMD_HIST_CLEAR, 4'hF, REF_COMMAND,
                   "history clear during validation");
    wait_valid();
    rd(A_STATUS, r);
    check(r[ST_ENABLED], "baseline enable");
    expect_refused(1'b1, A_LOOKAHEAD, 9, 4'hF, REF_STATIC, "static write while enabled");
    expect_refused(1'b1, 16'h8004, 9, 4'hF, REF_STATIC, "table write while enabled");
    expect_refused(1'b0, 16'hFFFC, 0, 0, REF_STATIC, "table read while enabled");
    expect_refused(1'b1, A_CMD, CMD_ENABLE, 4'hF, REF_COMMAND, "enable while enabled");
    expect_refused(1'b1, A_CMD, CMD_HIST_CLEAR, 4'hF, REF_COMMAND, "history clear while enabled");
    wr(A_SLEW_UP, 32'h10);
    wr(A_INT_ENABLE, 32'h0);
    if (BHC == 0) begin
      apb(1'b1, A_BHC_C1, 32'h1234, 4'hF, r, err, ws);
      check(!err, "left-out static register write while enabled is not refused");
      apb(1'b1, A_BHC_C2, 32'h1234, 4'h1, r, err, ws);
      check(!err, "left-out register write with partial strobe is not refused");
    end
    if (RB == 0) begin
      apb(1'b1, A_LOOP_LATENCY, 32'h1234, 4'hF, r, err, ws);
      check(!err, "left-out loop latency write is not refused");
    end
    disable_block();
    rd(A_STATUS, r);
    check(!r[ST_ENABLED], "disabled");
    check(gtab_reqs == 34, $sformatf("gain table requests %0d", gtab_reqs));
    drain_events();

    // reset in mid-transfer, then an access in the first cycle after reset
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 16'hFFFC;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    check(!pready, "PREADY low in reset");
    psel    = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    psel = 1'b1;
    penable = 1'b0;
    paddr = A_FEATURE;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(pready && !pslverr, "access right after reset completes");
    check(prdata == FEATURE_WORD, "first read after reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    rd(A_BUDGET, r);
    check(r == 0, "reset cleared the shadow set");
    rd(A_STATUS, r);
    check(r[ST_FIRST] && !r[ST_ENABLED], "reset state");

    // access phase already present in the first cycle after reset
    @(negedge clk);
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b1;
    pwrite  = 1'b1;
    paddr   = A_MA_REF;
    pwdata  = 32'h55;
    pstrb   = 4'hF;
    @(negedge clk);
    check(!pready, "PREADY low in reset with access");
    rst_n = 1'b1;
    @(negedge clk);
    check(pready && !pslverr, "completion after reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    rd(A_MA_REF, r);
    check(r == 32'h55, "write decided in the first cycle after reset");
  endtask

  // ==========================================================================
  // Test: validation refusals on enable and commit, derived constants
  // ==========================================================================
  task automatic enable_case(input int bit_index, input string what);
    logic [15:0] exp;
    bit passed;
    exp = model_reasons(1'b0, env_not_drained(), heat_now());
    check(exp[bit_index], {what, ": case does not hit its reason"});
    do_enable(what, passed);
    check(!passed, {what, ": enabled"});
    if (passed) disable_block();
  endtask

  task automatic boundary_case(input bit expect_pass, input string what);
    bit passed;
    wr(A_CMD, CMD_HIST_CLEAR);
    m_kept = 1'b0;
    load_set();
    do_enable(what, passed);
    check(passed == expect_pass, {what, ": outcome"});
    if (passed) disable_block();
  endtask

  task automatic commit_case(input int bit_index, input string what);
    logic [15:0] exp;
    bit passed;
    load_shadow();
    exp = model_reasons(1'b1, 1'b0, heat_now());
    check(exp[bit_index], {what, ": case does not hit its reason"});
    do_commit(what, passed);
    check(!passed, {what, ": armed"});
    if (passed) wr(A_CMD, CMD_CANCEL);
  endtask

  task automatic test_valid();
    set_t keep;
    bit passed;
    logic [31:0] r;
    int wide_shift[4] = '{0, 9, 10, 40};

    baseline();
    wr(A_INT_ENABLE, 32'h3F);

    // every enable refusal, each from the baseline
    keep = m;
    m.heat_init = m.heat_limit + 1;
    load_set();
    enable_case(R_HEAT_BELOW, "enable, heat limit below the initial heat");
    rd(A_INT_STATUS, r);
    check(r[INT_ENABLE_REF], "ENABLE_REF interrupt");
    @(negedge clk);
    check(irq, "irq for ENABLE_REF");
    wr(A_INT_STATUS, 32'h20);
    rd(A_INT_STATUS, r);
    check(!r[INT_ENABLE_REF], "ENABLE_REF cleared");
    m = keep;
    m.kmax[0] = 300;
    load_set();
    enable_case(R_MIN_MAX, "enable, min above max");
    m = keep;
    m.pcap = 38399;
    load_set();
    enable_case(R_MIN_POWER, "enable, min above power cap");
    m = keep;
    m.heat_limit = 30000000;
    load_set();
    enable_case(R_MIN_HEAT, "enable, min above heat equilibrium");
    m = keep;
    m.budget = 383999;
    load_set();
    enable_case(R_MIN_BUDGET, "enable, N x min above budget");
    m = keep;
    m.fallback = 300;
    load_set();
    enable_case(R_FB_RANGE, "enable, fallback below min");
    m = keep;
    m.fallback = 12801;
    load_set();
    enable_case(R_FB_RANGE, "enable, fallback above max");
    m = keep;
    m.pcap = 100000;
    load_set();
    enable_case(R_FB_POWER, "enable, fallback above power cap");
    m = keep;
    m.heat_limit = 100000000;
    load_set();
    enable_case(R_FB_HEAT, "enable, fallback above heat equilibrium");
    m = keep;
    m.budget = 1000000;
    load_set();
    enable_case(R_FB_BUDGET, "enable, N x fallback above budget");

    // static ranges
    m = keep;
    m.nch = 15;
    load_set();
    enable_case(R_STATIC_RANGE, "enable, NCH 15");
    m.nch = 1025;
    load_set();
    enable_case(R_STATIC_RANGE, "enable, NCH 1025");
    m = keep;
    m.nrg = 0;
    load_set();
    enable_case(R_STATIC_RANGE, "enable, NRG 0");
    m.nrg = 9;
    load_set();
    enable_case(R_STATIC_RANGE, "enable, NRG 9");
    m = keep;
    m.nviews = 599;
    load_set();
    enable_case(R_STATIC_RANGE, "enable, N 599");
    m.nviews = 4802;
    load_set();
    enable_case(R_STATIC_RANGE, "enable, N 4802");
    m.nviews = 1201;
    load_set();
    enable_case(R_STATIC_RANGE, "enable, N odd");
    m = keep;
    m.lookahead = 0;
    load_set();
    enable_case(R_STATIC_RANGE, "enable, d 0");
    m.lookahead = 257;
    load_set();
    enable_case(R_STATIC_RANGE, "enable, d 257");
    m = keep;
    m.kv[0] = 0;
    load_set();
    enable_case(R_STATIC_RANGE, "enable, kV 0");
    m = keep;
    m.kheat = 0;
    load_set();
    enable_case(R_STATIC_RANGE, "enable, k_heat 0");
    m = keep;
    m.ack = 0;
    load_set();
    enable_case(R_STATIC_RANGE, "enable, ack deadline 0");
    m = keep;
    m.period = 20;
    load_set();
    enable_case(R_STATIC_RANGE, "enable, view period 20");

    // not drained
    m = keep;
    load_set();
    ing_busy = 1'b1;
    enable_case(R_NOT_DRAINED, "enable, ingest busy");
    ing_busy = 1'b0;
    glk_seq_next = ing_seq_next + 2;
    enable_case(R_NOT_DRAINED, "enable, records in flight");
    glk_seq_next = ing_seq_next;

    // largest legal geometry passes, then the first enable loads the heat
    m = keep;
    m.nch = 1024;
    m.nrg = 8;
    m.nviews = 4800;
    m.lookahead = 256;
    m.budget = 32'd200_000_000;
    load_set();
    do_enable("enable, largest geometry", passed);
    check(passed, "largest geometry enabled");
    disable_block();

    // every cap met with equality passes, one unit beyond refuses
    m = keep;
    m.fallback = m.kmin[0];
    m.kcool = 32'h8000_0000;
    m.heat_limit = 75000;
    m.pcap = 38400;
    m.budget = 384000;
    boundary_case(1'b1, "enable, every cap met with equality");
    m.heat_limit = 74999;
    boundary_case(1'b0, "enable, heat equilibrium one below");
    m.heat_limit = 75000;
    m.pcap = 38399;
    boundary_case(1'b0, "enable, power cap one below");
    m.pcap   = 38400;
    m.budget = 383999;
    boundary_case(1'b0, "enable, budget one below");

    // commit refusals against the active set
    m = keep;
    load_set();
    do_enable("enable, baseline", passed);
    check(passed, "baseline enabled");
    m.pcap = 38399;
    commit_case(R_MIN_POWER, "commit, min above power cap");
    rd(A_INT_STATUS, r);
    check(r[INT_COMMIT_REF], "COMMIT_REF interrupt");
    m = keep;
    m.heat_limit = 30000000;
    commit_case(R_MIN_HEAT, "commit, min above heat equilibrium");
    m = keep;
    m.budget = 383999;
    commit_case(R_MIN_BUDGET, "commit, N x min above budget");
    m = keep;
    m.fallback = 100;
    commit_case(R_FB_RANGE, "commit, fallback below min");
    m = keep;
    m.fallback = 13000;
    commit_case(R_FB_RANGE, "commit, fallback above max");
    m = keep;
    m.pcap = 100000;
    commit_case(R_FB_POWER, "commit, fallback above power cap");
    m = keep;
    m.heat_limit = 100000000;
    commit_case(R_FB_HEAT, "commit, fallback above heat equilibrium");
    m = keep;
    m.budget = 1000000;
    commit_case(R_FB_BUDGET, "commit, N x fallback above budget");
    m = keep;
    m.budget = keep.budget - 1;
    commit_case(R_BUDGET_LOWERED, "commit, budget lowered over the history");

    // heat check of a commit that lowers the limit in force by one
    m = keep;
    m.heat_limit = keep.heat_limit - 1;
    lim_heat = 32'h4000_0001;
    commit_case(R_HEAT_BELOW, "commit, heat limit below limiter heat");
    lim_heat = 0;
    chk_heat = 32'h5000_0000;
    commit_case(R_HEAT_BELOW, "commit, heat limit below checker heat");
    chk_heat = m.heat_limit - 32'(model_margin()) + 1;
    commit_case(R_HEAT_BELOW, "commit, present heat plus margin one above the limit");
    chk_heat = m.heat_limit - 32'(model_margin());
    load_shadow();
    do_commit("commit, present heat plus margin equal to the limit", passed);
    check(passed, "commit at the margin armed");
    wr(A_CMD, CMD_CANCEL);
    chk_heat = m.heat_limit;
    commit_case(R_HEAT_BELOW, "commit, heat limit equal to the present heat");

    // a commit that keeps or raises the limit in force is not checked
    m = keep;
    chk_heat = 32'h5000_0000;
    load_shadow();
    do_commit("commit, kept heat limit below checker heat", passed);
    check(passed, "kept heat limit refused");
    wr(A_CMD, CMD_CANCEL);
    m.heat_limit = keep.heat_limit + 1;
    lim_heat = 32'h5000_0000;
    load_shadow();
    do_commit("commit, raised heat limit below limiter heat", passed);
    check(passed, "raised heat limit refused");
    wr(A_CMD, CMD_CANCEL);
    lim_heat = 0;
    chk_heat = 0;
    m = keep;
    m.heat_limit = 32'h2000_0000;
    load_shadow();
    do_commit("commit, heat limit lowered above the present heat", passed);
    check(passed, "lowered heat limit armed");
    wr(A_CMD, CMD_CANCEL);

    // budget lowered over a kept history at enable
    disable_block();
    m = keep;
    m.budget = keep.budget - 10;
    load_set();
    enable_case(R_BUDGET_LOWERED, "enable, budget lowered over the kept history");
    lim_heat = 32'h4000_0001;
    enable_case(R_HEAT_BELOW, "enable, heat limit below the present heat");
    lim_heat  = 0;
    m.kmin[0] = keep.kmin[0] + 1;
    load_set();
    do_enable("enable, lower budget with a new kV entry", passed);
    check(passed, "lower budget accepted with a clearing enable");
    disable_block();
    m.budget = m.budget - 10;
    load_set();
    enable_case(R_BUDGET_LOWERED, "enable, budget lowered again");
    wr(A_CMD, CMD_HIST_CLEAR);
    m_kept = 1'b0;
    rd(A_STATUS, r);
    check(!r[ST_HIST_KEPT], "history no longer kept");
    do_enable("enable, lower budget after a history clear", passed);
    check(passed, "lower budget accepted after a clear");
    disable_block();

    // Margin of the widest kV, max and k_heat. The shifts put it above 2^41,
    // above 2^32, just below 2^32 and at zero.
    foreach (wide_shift[j]) begin
      m = keep;
      m.kv[0] = 255;
      m.kmin[0] = 16;
      m.kmax[0] = 16'hFFFF;
      m.kheat = 16'hFFFF;
      m.kcool = 32'hFFFF_FFFF;
      m.fallback = 16;
      m.heat_limit = 32'hFFFF_FFFF;
      m.shift = wide_shift[j];
      lim_heat = 0;
      chk_heat = 0;
      load_set();
      do_enable($sformatf("enable, widest margin at shift %0d", m.shift), passed);
      check(passed, $sformatf("widest margin at shift %0d: enable refused", m.shift));
      m.heat_limit = m.heat_limit - 32'd15;
      if (model_margin() > longint'(m.heat_limit)) begin
        commit_case(R_HEAT_BELOW, $sformatf(
                    "commit, widest margin at shift %0d above the limit", m.shift));
      end else begin
        chk_heat = m.heat_limit - 32'(model_margin()) + 1;
        commit_case(R_HEAT_BELOW, $sformatf(
                    "commit, widest margin at shift %0d one above", m.shift));
        chk_heat = m.heat_limit - 32'(model_margin());
        load_shadow();
        do_commit($sformatf("commit, widest margin at shift %0d equal", m.shift), passed);
        check(passed, $sformatf("widest margin at shift %0d: equal heat refused", m.shift));
        wr(A_CMD, CMD_CANCEL);
      end
      disable_block();
    end

    // random sets near every boundary
    for (int i = 0; i < 150; i++) begin
      m = keep;
      m.kv_sel = 2'($urandom_range(0, 3));
      m.kv[m.kv_sel] = 8'($urandom_range(1, 150));
      m.kmin[m.kv_sel] = 16'($urandom_range(16, 800));
      m.kmax[m.kv_sel] = 16'($urandom_range(400, 16000));
      m.fallback = 16'($urandom_range(0, 2000));
      m.nviews = 13'($urandom_range(598, 4802));
      m.kheat = 16'($urandom_range(0, 65535));
      m.shift = 6'($urandom_range(0, 40));
      m.kcool = $urandom();
      m.heat_limit = $urandom();
      m.pcap = 32'($urandom_range(0, 3000000));
      m.budget = 32'($urandom_range(100000, 8000000));
      m.heat_init = $urandom_range(0, 1) ? 32'd0 : $urandom();
      lim_heat = $urandom_range(0, 1) ? 32'd0 : $urandom();
      chk_heat = $urandom_range(0, 1) ? 32'd0 : $urandom();
      load_set();
      do_enable($sformatf("random enable %0d", i), passed);
      if (passed) begin
        m.pcap = 32'($urandom_range(0, 3000000));
        m.budget = m.budget + 32'($urandom_range(0, 10)) - 5;
        m.fallback = 16'($urandom_range(0, 2000));
        m.heat_limit = $urandom();
        load_shadow();
        do_commit($sformatf("random commit %0d", i), passed);
        if (passed) wr(A_CMD, CMD_CANCEL);
        disable_block();
      end
    end
    lim_heat = 0;
    chk_heat = 0;
  endtask

  // ==========================================================================
  // Test: commit arm, attach, completion, cancel and races
  // ==========================================================================
  task automatic test_commit();
    logic [31:0] r, vr_before;
    bit passed, err;
    int ws, loads, clears, inits, safes;
    int unsigned t_dec;

    baseline();
    load_set();
    wr(A_INT_ENABLE, 32'h3E);
    do_enable("first enable", passed);
    check(passed, "first enable passed");
    check(n_heat_init == 1 && n_hist_clear == 1 && n_cfg_load == 1, "first enable pulses");

    // arm, shadow locked, cancel
    m.budget = m.budget + 1000;
    load_shadow();
    do_commit("commit 1", passed);
    check(passed && commit_armed, "commit 1 armed");
    expect_refused(1'b1, A_BUDGET, 1, 4'hF, REF_SHADOW, "shadow write while armed");
    expect_refused(1'b1, A_CMD, CMD_COMMIT, 4'hF, REF_COMMAND, "commit while armed");
    wr(A_CMD, CMD_CANCEL);
    check(!commit_armed, "cancel drops the commit");
    rd(A_BUDGET, r);
    check(r == m.budget, "shadow kept after cancel");
    wr(A_SLEW_UP, 32'h22);

    // arm, attach, locked through disable, completion
    do_commit("commit 2", passed);
    check(passed, "commit 2 armed");
    attach_now();
    rd(A_STATUS, r);
    check(r[ST_ATTACHED] && !r[ST_ARMED], "commit 2 attached");
    expect_refused(1'b1, A_CMD, CMD_CANCEL, 4'hF, REF_COMMAND, "cancel after attach");
    expect_refused(1'b1, A_FALLBACK, 1700, 4'hF, REF_SHADOW, "shadow write while attached");
    disable_block();
    rd(A_STATUS, r);
    check(r[ST_ATTACHED] && !r[ST_ENABLED], "still attached after disable");
    expect_refused(1'b1, A_FALLBACK, 1700, 4'hF, REF_SHADOW, "shadow write attached, disabled");
    expect_refused(1'b1, A_NVIEWS, 1200, 4'hF, REF_STATIC, "static write attached, disabled");
    expect_refused(1'b1, A_CMD, CMD_HIST_CLEAR, 4'hF, REF_COMMAND, "history clear while attached");
    enable_case(R_NOT_DRAINED, "enable while attached");
    complete_now();
    rd(A_STATUS, r);
    check(!r[ST_ATTACHED], "commit 2 complete");
    rd(A_COMMIT_COUNT, r);
    check(r == 1, "commit count 1");
    rd(A_INT_STATUS, r);
    check(r[INT_COMMIT_DONE], "COMMIT_DONE interrupt");
    expect_event(EV_COMMIT_DONE, 32'd1, "commit done event");
    wr(A_FALLBACK, 1700);
    m.fallback = 1700;

    // a second enable with the same kV entry and N keeps the history and heat
    do_enable("second enable", passed);
    check(passed, "second enable passed");
    check(n_heat_init == 1 && n_hist_clear == 1 && n_cfg_load == 2, "second enable pulses");

    // disable cancels an armed commit
    do_commit("commit 3", passed);
    check(passed, "commit 3 armed");
    wr(A_CMD, CMD_CANCEL);
    wr(A_CMD, CMD_COMMIT);
    expect_refused(1'b1, A_CMD, CMD_COMMIT, 4'hF, REF_COMMAND, "commit during validation");
    expect_refused(1'b1, A_CMD, CMD_CANCEL, 4'hF, REF_COMMAND, "cancel during validation");
    wait_valid();
    disable_block();
    check(!commit_armed, "disable cancels the armed commit");
    rd(A_STATUS, r);
    check(!r[ST_ATTACHED] && !r[ST_ARMED], "nothing pending after disable");
    wr(A_FALLBACK, 1600);
    m.fallback = 1600;

    // new N clears the history, not the heat
    m.nviews   = 1000;
    wr(A_NVIEWS, 1000);
    do_enable("enable with new N", passed);
    check(passed, "enable with new N passed");
    check(n_heat_init == 1 && n_hist_clear == 2, "new N pulses hist_clear only");

    // cancel and attach in one cycle: the attach wins
    m.budget = m.budget + 500;
    load_shadow();
    do_commit("commit 4", passed);
    hook_attach_access = 1'b1;
    apb(1'b1, A_CMD, CMD_CANCEL, 4'hF, r, err, ws);
    model_attached();
    check(err, "cancel in the attach cycle refused");
    expect_event(EV_APB_REF, own_apb_data(REF_COMMAND, 1, A_CMD), "cancel race event");
    rd(A_STATUS, r);
    check(r[ST_ATTACHED] && !r[ST_ARMED], "attached after the cancel race");
    complete_now();
    expect_event(EV_COMMIT_DONE, 32'd2, "commit 4 done");

    // the attached budget is the new floor for later commits
    m.budget = m.budget - 100;
    load_shadow();
    do_commit("commit below the attached budget", passed);
    check(!passed, "budget below the attached commit refused");
    m.budget = m.budget + 100;
    load_shadow();

    // disable and attach in one cycle: disabled and attached
    do_commit("commit 5", passed);
    hook_attach_access = 1'b1;
    apb(1'b1, A_CMD, CMD_DISABLE, 4'hF, r, err, ws);
    model_attached();
    check(!err, "disable in the attach cycle accepted");
    rd(A_STATUS, r);
    check(r[ST_ATTACHED] && !r[ST_ENABLED] && !r[ST_ARMED], "disable race outcome");
    complete_now();
    expect_event(EV_COMMIT_DONE, 32'd3, "commit 5 done");
    do_enable("enable after race", passed);
    check(passed, "enable after race");

    // shadow write in the completion cycle is refused
    do_commit("commit 6", passed);
    attach_now();
    expect_refused(1'b1, A_CMD, CMD_COMMIT, 4'hF, REF_COMMAND, "commit while attached");
    expect_refused(1'b1, A_CMD, CMD_ENABLE, 4'hF, REF_COMMAND, "enable while attached and enabled");
    hook_done_access = 1'b1;
    apb(1'b1, A_FALLBACK, 1650, 4'hF, r, err, ws);
    m_commits++;
    m_attached = 1'b0;
    check(err, "shadow write in the completion cycle refused");
    expect_event(EV_COMMIT_DONE, 32'd4, "commit 6 done ahead of the refusal");
    expect_event(EV_APB_REF, own_apb_data(REF_SHADOW, 1, A_FALLBACK), "completion race");
    wr(A_FALLBACK, 1650);
    m.fallback = 1650;

    // validation latency, and disable in the result cycle of a commit
    wr(A_CMD, CMD_COMMIT);
    t_dec = last_decision;
    while (cyc < t_dec + VAL_LAT - 1) @(negedge clk);
    check(!commit_armed, "armed before the validation latency");
    @(negedge clk);
    check(commit_armed, $sformatf("not armed %0d cycles after the decision", VAL_LAT));
    wr(A_CMD, CMD_CANCEL);
    rd(A_VAL_RESULT, vr_before);
    wr(A_CMD, CMD_COMMIT);
    t_dec = last_decision;
    while (cyc < t_dec + VAL_LAT - 3) @(negedge clk);
    apb(1'b1, A_CMD, CMD_DISABLE, 4'hF, r, err, ws);
    check(last_decision == t_dec + VAL_LAT, $sformatf(
          "disable decided at +%0d", last_decision - t_dec));
    idle(4);
    check(!commit_armed && !reg_enable, "disable wins over a passing commit");
    rd(A_STATUS, r);
    check(!r[ST_VBUSY], "validation aborted");
    rd(A_VAL_RESULT, r);
    check(r == vr_before, "aborted validation left VAL_RESULT");

    // disable in the result cycle of an enable
    loads = n_cfg_load;
    wr(A_CMD, CMD_ENABLE);
    t_dec = last_decision;
    while (cyc < t_dec + VAL_LAT - 3) @(negedge clk);
    apb(1'b1, A_CMD, CMD_DISABLE, 4'hF, r, err, ws);
    check(last_decision == t_dec + VAL_LAT, "disable decided in the enable result cycle");
    idle(4);
    check(!reg_enable && n_cfg_load == loads, "disable wins over a passing enable");
    do_enable("enable after aborted enable", passed);
    check(passed, "enable after aborted enable");

    // history clear command and safe clear
    disable_block();
    clears = n_hist_clear;
    loads  = n_cfg_load;
    wr(A_CMD, CMD_HIST_CLEAR);
    m_kept = 1'b0;
    idle(2);
    check(n_hist_clear == clears + 1 && n_cfg_load == loads, "history clear pulse");
    safes = n_safe_clear;
    wr(A_CMD, CMD_SAFE_CLEAR);
    idle(2);
    check(n_safe_clear == safes + 1, "safe clear pulse");
    inits = n_heat_init;
    do_enable("enable after history clear", passed);
    check(n_heat_init == inits, "heat never initialized again");

    // reset with a commit attached, then the first enable initializes again
    do_commit("commit before reset", passed);
    attach_now();
    reset_dut();
    rd(A_STATUS, r);
    check(r[ST_FIRST] && !r[ST_ATTACHED] && !r[ST_ARMED] && !r[ST_ENABLED], "reset state");
    baseline();
    load_set();
    inits = n_heat_init;
    do_enable("first enable after reset", passed);
    check(n_heat_init == inits + 1, "heat initialized at the first enable after reset");
  endtask

  // ==========================================================================
  // Test: heat check of an armed commit
  // ==========================================================================
  longint unsigned ceiling;

  task automatic set_heat(input logic [31:0] lim, input logic [31:0] chk);
    lim_heat = lim;
    chk_heat = chk;
  endtask

  task automatic expect_no_event(input string what);
    bit v;
    logic [7:0] c;
    logic [15:0] sq;
    logic [31:0] d;
    pop(v, c, sq, d);
    check(!v, $sformatf("%s: unexpected event %02h data %08h", what, c, d));
  endtask

  task automatic expect_val_result(input logic [31:0] exp, input string what);
    logic [31:0] r;
    rd(A_VAL_RESULT, r);
    check(r == exp, $sformatf("%s: VAL_RESULT %08h, expected %08h", what, r, exp));
  endtask

  task automatic expect_commit_ref(input bit set, input string what);
    logic [31:0] r;
    rd(A_INT_STATUS, r);
    check(r[INT_COMMIT_REF] == set, $sformatf("%s: COMMIT_REF %0d", what, r[INT_COMMIT_REF]));
    if (set) wr(A_INT_STATUS, 32'(1) << INT_COMMIT_REF);
  endtask

  // the heat refusal of an armed commit, seen after its cycle
  task automatic expect_heat_refusal(input string what);
    logic [31:0] r;
    rd(A_STATUS, r);
    check(!r[ST_ARMED] && !r[ST_ATTACHED], {what, ": commit still pending"});
    expect_val_result(VR_COMMIT | 32'(HEAT_BELOW), what);
    expect_commit_ref(1'b1, what);
    expect_event(EV_COMMIT_REF, 32'(HEAT_BELOW), {what, ": refusal event"});
    expect_no_event(what);
  endtask

  task automatic arm_commit(input string what);
    bit passed;
    do_commit(what, passed);
    check(passed && commit_armed, {what, ": not armed"});
  endtask

  // A write with the heat (lim, chk) from cycle n counted from its decision
  // cycle, where -1 is the setup cycle.
  task automatic write_with_heat(input logic [15:0] a, input logic [31:0] d, input int n,
                                 input logic [31:0] lim, input logic [31:0] chk, output bit err);
    logic [31:0] rd_data;
    int ws;
    int unsigned t_dec;
    if (n <= 0) begin
      hook_heat_lim = lim;
      hook_heat_chk = chk;
      hook_heat_at  = n;
      apb(1'b1, a, d, 4'hF, rd_data, err, ws);
    end else begin
      apb(1'b1, a, d, 4'hF, rd_data, err, ws);
      t_dec = last_decision;
      while (cyc < t_dec - 1 + n) @(negedge clk);
      check(cyc == t_dec - 1 + n, $sformatf("heat for cycle %0d driven late", n));
      set_heat(lim, chk);
    end
  endtask

  // Start a validation with the heat (lim_before, chk_before), change it to
  // (lim, chk) in cycle n counted from the decision cycle, and check the result.
  // A commit refused for heat from the result cycle on has passed its
  // validation, so the armed check refuses it and it is never seen armed.
  task automatic heat_case(input string what, input bit commit, input logic [31:0] lim_before,
                           input logic [31:0] chk_before, input int n, input logic [31:0] lim,
                           input logic [31:0] chk, input logic [15:0] reasons);
    bit err;

    // stimulus
    set_heat(lim_before, chk_before);
    write_with_heat(A_CMD, commit ? CMD_COMMIT : CMD_ENABLE, n, lim, chk, err);
    check(!err, $sformatf("write 0x%04h refused", A_CMD));

    // refused by the armed check
    if (commit && n >= VAL_LAT && reasons != 16'h0) begin
      check(!commit_armed, "armed in the result cycle");
      @(negedge clk);
      check(!commit_armed, "armed in the first armed cycle although the check failed");
      idle(2);
      expect_heat_refusal(what);
      return;
    end

    // decided by the validation
    wait_valid();
    expect_val_result((commit ? VR_COMMIT : VR_ENABLE) | 32'(reasons), what);
    if (reasons == 16'h0) begin
      if (commit) check(commit_armed, {what, ": not armed"});
      else check(reg_enable, {what, ": not enabled"});
      if (!commit) model_enabled();
    end else begin
      expect_event(commit ? EV_COMMIT_REF : EV_ENABLE_REF, 32'(reasons), what);
    end
  endtask

  task automatic test_commit_heat();
    logic [31:0] r;
    bit passed, err;
    logic [31:0] limit;
    logic [31:0] upper;
    logic [31:0] upper_ceiling;

    // The enable puts a higher limit in force, so the commits at the
    // baseline limit lower it and are checked.
    baseline();
    limit = m.heat_limit;
    upper = limit + 32'h0100_0000;
    m.heat_limit = upper;
    load_set();
    wr(A_INT_ENABLE, 32'h3E);
    do_enable("enable", passed);
    check(passed, "enabled");
    ceiling = longint'(limit) - model_margin();
    upper_ceiling = upper - 32'(model_margin());
    check(model_margin() == 64'd4_500_000, "margin of the baseline set");
    m.heat_limit = limit;
    load_shadow();

    // heat plus margin equal to the limit stays armed and attaches
    set_heat(32'(ceiling), 32'(ceiling) - 7);
    arm_commit("commit at the ceiling");
    idle(40);
    check(commit_armed, "armed with heat plus margin equal to the limit");
    attach_now();
    complete_now();
    expect_event(EV_COMMIT_DONE, 32'd1, "commit at the ceiling done");
    expect_val_result(VR_COMMIT, "commit at the ceiling");

    // keeping the attached limit is not checked, heat crossing while armed
    set_heat(32'(ceiling) - 1000, 32'd0);
    arm_commit("commit keeping the limit");
    @(negedge clk);
    set_heat(32'(ceiling) + 1, 32'(ceiling) + 1);
    idle(40);
    check(commit_armed, "kept limit withdrawn with heat plus margin above it");
    attach_now();
    complete_now();
    expect_event(EV_COMMIT_DONE, 32'd2, "commit keeping the limit done");
    expect_val_result(VR_COMMIT, "commit keeping the limit");
    expect_commit_ref(1'b0, "commit keeping the limit");

    // raising the limit is not checked either, and the raised limit is in force
    m.heat_limit = upper;
    load_shadow();
    set_heat(upper_ceiling + 1, upper_ceiling + 1);
    arm_commit("commit raising the limit");
    idle(40);
    check(commit_armed, "raised limit withdrawn with heat plus margin above it");
    attach_now();
    complete_now();
    expect_event(EV_COMMIT_DONE, 32'd3, "commit raising the limit done");
    expect_commit_ref(1'b0, "commit raising the limit");

    // one below the limit in force is checked
    m.heat_limit = upper - 1;
    load_shadow();
    set_heat(upper_ceiling, 32'd0);
    do_commit("commit one below the limit in force", passed);
    check(!passed, "commit one below the limit in force armed");
    expect_val_result(VR_COMMIT | 32'(HEAT_BELOW), "commit one below the limit in force");
    expect_commit_ref(1'b1, "commit one below the limit in force");
    set_heat(upper_ceiling - 1, 32'd0);
    arm_commit("commit one below, heat at its ceiling");

    // a cancelled commit leaves the limit in force as it was
    wr(A_CMD, CMD_CANCEL);
    set_heat(32'd0, upper_ceiling);
    do_commit("commit one below after a cancel", passed);
    check(!passed, "cancel put its limit in force");
    expect_commit_ref(1'b1, "commit one below after a cancel");
    m.heat_limit = upper + 10;
    load_shadow();
    arm_commit("commit raising by ten, cancelled");
    wr(A_CMD, CMD_CANCEL);
    m.heat_limit = upper + 9;
    load_shadow();
    set_heat(upper_ceiling + 10, upper_ceiling + 10);
    arm_commit("commit below the cancelled limit");
    idle(40);
    check(commit_armed, "commit below the cancelled limit withdrawn");
    wr(A_CMD, CMD_CANCEL);

    // the baseline limit is now below the limit in force
    m.heat_limit = limit;
    load_shadow();
    set_heat(32'(ceiling) + 1, 32'd0);
    do_commit("commit back to the first limit", passed);
    check(!passed, "commit back to the first limit armed");
    expect_commit_ref(1'b1, "commit back to the first limit");

    // limiter heat one above while armed: withdrawn in the next cycle
    set_heat(32'(ceiling) - 1000, 32'd0);
    arm_commit("limiter heat crossing");
    @(negedge clk);
    lim_heat = 32'(ceiling) + 1;
    check(commit_armed, "armed in the cycle the check fails");
    @(negedge clk);
    check(!commit_armed, "armed in the refusal cycle");
    @(negedge clk);
    check(!commit_armed, "armed after the refusal");
    expect_heat_refusal("limiter heat crossing");
    wr(A_SLEW_UP, 32'h30);
    set_heat(0, 0);

    // checker heat one above, and angle meets the refusal cycle
    arm_commit("checker heat crossing");
    @(negedge clk);
    chk_heat = 32'(ceiling) + 1;
    @(negedge clk);
    ang_slot = 1'b1;
    check(!commit_armed, "angle sees an armed commit in the refusal cycle");
    @(negedge clk);
    ang_slot = 1'b0;
    expect_heat_refusal("checker heat crossing");
    set_heat(0, 0);

    // the check fails in the attach cycle: the attach wins
    arm_commit("crossing in the attach cycle");
    @(negedge clk);
    chk_heat = 32'(ceiling) + 1;
    check(commit_armed, "armed in the attach cycle");
    ang_slot = 1'b1;
    @(negedge clk);
    ang_slot = 1'b0;
    model_attached();
    idle(3);
    rd(A_STATUS, r);
    check(r[ST_ATTACHED] && !r[ST_ARMED], "attach wins over the failing check");
    expect_val_result(VR_COMMIT, "crossing in the attach cycle");
    expect_commit_ref(1'b0, "crossing in the attach cycle");
    expect_no_event("crossing in the attach cycle");
    complete_now();
    expect_event(EV_COMMIT_DONE, 32'd4, "commit attached at the crossing done");
    set_heat(0, 0);

    // put the higher limit back in force for the races below
    m.heat_limit = upper;
    load_shadow();
    arm_commit("commit restoring the higher limit");
    attach_now();
    complete_now();
    expect_event(EV_COMMIT_DONE, 32'd5, "commit restoring the higher limit done");
    m.heat_limit = limit;
    load_shadow();

    // cancel decided in the refusal cycle: refused, the heat refusal stands
    arm_commit("cancel in the refusal cycle");
    write_with_heat(A_CMD, CMD_CANCEL, -1, 32'(ceiling) + 1, 0, err);
    check(err, "cancel in the refusal cycle accepted");
    expect_event(EV_COMMIT_REF, 32'(HEAT_BELOW), "cancel race: heat refusal event");
    expect_event(EV_APB_REF, own_apb_data(REF_COMMAND, 1, A_CMD), "cancel race: cancel refused");
    expect_val_result(VR_COMMIT | 32'(HEAT_BELOW), "cancel in the refusal cycle");
    expect_commit_ref(1'b1, "cancel in the refusal cycle");
    rd(A_STATUS, r);
    check(!r[ST_ARMED] && !r[ST_ATTACHED], "cancel race: commit pending");
    set_heat(0, 0);

    // cancel decided in the cycle the check fails: the cancel wins
    arm_commit("cancel in the failing cycle");
    write_with_heat(A_CMD, CMD_CANCEL, 0, 32'(ceiling) + 1, 32'(ceiling) + 1, err);
    check(!err, "cancel in the failing cycle refused");
    idle(3);
    expect_val_result(VR_COMMIT, "cancel in the failing cycle");
    expect_commit_ref(1'b0, "cancel in the failing cycle");
    expect_no_event("cancel in the failing cycle");
    set_heat(0, 0);

    // shadow write decided in the refusal cycle is accepted
    arm_commit("shadow write in the refusal cycle");
    write_with_heat(A_SLEW_DOWN, 32'h44, -1, 0, 32'(ceiling) + 1, err);
    check(!err, "shadow write in the refusal cycle refused");
    check(shd_slew_down == 16'h44, "shadow write in the refusal cycle lost");
    expect_heat_refusal("shadow write in the refusal cycle");
    set_heat(0, 0);

    // commit decided in the refusal cycle starts a new validation
    arm_commit("commit in the refusal cycle");
    write_with_heat(A_CMD, CMD_COMMIT, -1, 32'(ceiling) + 1, 0, err);
    check(!err, "commit in the refusal cycle refused");
    expect_event(EV_COMMIT_REF, 32'(HEAT_BELOW), "commit race: heat refusal event");
    expect_val_result(VR_COMMIT | 32'(HEAT_BELOW), "commit race: heat refusal");
    rd(A_STATUS, r);
    check(r[ST_VBUSY], "commit race: no validation started");
    wait_valid();
    expect_val_result(VR_COMMIT | 32'(HEAT_BELOW), "commit race: new validation");
    expect_event(EV_COMMIT_REF, 32'(HEAT_BELOW), "commit race: new validation refused");
    expect_commit_ref(1'b1, "commit in the refusal cycle");
    expect_no_event("commit in the refusal cycle");
    set_heat(0, 0);

    // the validation takes the heat of cycle 150, with the margin
    heat_case("commit, heat at the ceiling from cycle 150", 1'b1, 32'(ceiling) + 1, 0, 150,
              32'(ceiling), 0, 16'h0);
    wr(A_CMD, CMD_CANCEL);

    heat_case("commit, heat above from cycle 150", 1'b1, 32'(ceiling), 0, 150, 32'(ceiling) + 1,
              0, HEAT_BELOW);
    expect_commit_ref(1'b1, "commit, heat above from cycle 150");

    // heat above from the result cycle: armed for no cycle, refused at 152
    heat_case("heat above from the result cycle", 1'b1, 0, 0, 151, 32'(ceiling) + 1, 0,
              HEAT_BELOW);
    set_heat(0, 0);

    // disable decided in the refusal cycle: disabled, no refusal
    arm_commit("disable in the refusal cycle");
    write_with_heat(A_CMD, CMD_DISABLE, -1, 32'(ceiling) + 1, 32'(ceiling) + 1, err);
    check(!err, "disable in the refusal cycle refused");
    idle(3);
    rd(A_STATUS, r);
    check(!r[ST_ENABLED] && !r[ST_ARMED] && !r[ST_ATTACHED], "disable race outcome");
    expect_val_result(VR_COMMIT, "disable in the refusal cycle");
    expect_commit_ref(1'b0, "disable in the refusal cycle");
    expect_no_event("disable in the refusal cycle");

    // enable takes the heat of cycle 150 without a margin
    heat_case("enable, heat at the limit from cycle 150", 1'b0, limit + 1, 0, 150, limit, limit,
              16'h0);
    disable_block();

    heat_case("enable, heat above from cycle 151", 1'b0, 0, limit, 151, 0, limit + 1, 16'h0);
    disable_block();

    heat_case("enable, heat above from cycle 150", 1'b0, 0, limit, 150, 0, limit + 1, HEAT_BELOW);
    check(!reg_enable, "enable, heat above from cycle 150: enabled");
    rd(A_INT_STATUS, r);
    wr(A_INT_STATUS, r & 32'h7E);

    // a margin above the limit refuses every commit that lowers it, not the
    // enable and not a commit that keeps it
    set_heat(0, 0);
    m.kcool = 32'h8000_0000;
    m.heat_limit = 100000;
    m.fallback = m.kmin[0];
    wr(A_HEAT_KCOOL, m.kcool);
    load_shadow();
    do_enable("enable, limit below the margin", passed);
    check(passed, "enable, limit below the margin refused");
    do_commit("commit, kept limit below the margin", passed);
    check(passed, "commit, kept limit below the margin refused");
    expect_val_result(VR_COMMIT, "commit, kept limit below the margin");
    wr(A_CMD, CMD_CANCEL);
    m.heat_limit = 99999;
    load_shadow();
    do_commit("commit, lowered limit below the margin", passed);
    check(!passed, "commit, lowered limit below the margin armed");
    expect_val_result(VR_COMMIT | 32'(HEAT_BELOW), "commit, lowered limit below the margin");
    drain_events();
  endtask

  // ==========================================================================
  // Test: events, FIFO and interrupt
  // ==========================================================================
  typedef struct {
    logic [7:0]  code;
    logic [15:0] seq;
    logic [31:0] data;
  } ev_t;

  ev_t sent[4][$];
  int pushed;

  task automatic source_burst(input logic [3:0] which, input int n);
    for (int k = 0; k < n; k++) begin
      @(negedge clk);
      for (int i = 0; i < 4; i++) begin
        src_valid[i] = which[i];
        if (which[i]) begin
          src_code[i] = 8'h10 * 8'(i + 1) + 8'(k % 15);
          src_seq[i]  = 16'(pushed);
          src_data[i] = $urandom();
          sent[i].push_back('{src_code[i], src_seq[i], src_data[i]});
          pushed++;
        end
      end
    end
    @(negedge clk);
    src_valid = 4'h0;
  endtask

  task automatic check_pop_source(input string what);
    bit v;
    logic [7:0] c;
    logic [15:0] s;
    logic [31:0] d;
    int src;
    pop(v, c, s, d);
    check(v, {what, ": FIFO empty"});
    if (!v) return;
    src = int'(c[7:4]) - 1;
    if (src < 0 || src > 3 || sent[src].size() == 0) begin
      check(0, $sformatf("%s: unexpected code %02h", what, c));
      return;
    end
    check(c == sent[src][0].code && s == sent[src][0].seq && d == sent[src][0].data, $sformatf(
          "%s: source %0d order or content", what, src));
    void'(sent[src].pop_front());
  endtask

  task automatic test_events();
    logic [31:0] r, drops;
    bit err, v;
    int ws, n_pop, n_drop, n_own;
    logic [ 7:0] c;
    logic [15:0] s;
    logic [31:0] d;

    pushed = 0;
    wr(A_INT_ENABLE, 32'h3F);
    rd(A_INT_STATUS, r);
    check(r == 32'h0, "no interrupt cause after reset");
    check(!irq, "irq low");

    // every source at the highest rate: four in four cycles, together
    source_burst(4'hF, 4);
    idle(20);
    rd(A_EVT_STATUS, r);
    check(r[5:0] == 16, $sformatf("16 events queued, count %0d", r[5:0]));
    rd(A_INT_STATUS, r);
    check(r[INT_EVT_PENDING], "EVT_PENDING");
    check(irq, "irq for pending events");
    wr(A_INT_STATUS, 32'h1);
    rd(A_INT_STATUS, r);
    check(r[INT_EVT_PENDING], "EVT_PENDING is a level, not cleared by W1C");
    // round robin: the first four come from four different sources
    begin
      bit [3:0] seen;
      seen = 4'h0;
      for (int i = 0; i < 4; i++) begin
        rd(A_EVT_HEAD, r);
        seen[int'(r[7:4])-1] = 1'b1;
        check_pop_source("burst");
      end
      check(seen == 4'hF, $sformatf("round robin, sources seen %b", seen));
    end
    for (int i = 4; i < 16; i++) check_pop_source("burst");
    rd(A_EVT_HEAD, r);
    check(!r[31], "FIFO empty after the burst");
    rd(A_EVT_DATA, r);
    check(r == 0, "pop on empty returns zero");
    rd(A_EVT_STATUS, r);
    check(r[5:0] == 0, "count zero");

    // push and pop in one cycle on an empty FIFO
    hook_src_setup = 4'b0001;
    apb(1'b0, A_EVT_DATA, 0, 0, r, err, ws);
    sent[0].push_back('{8'h1F, 16'hA000, 32'h5EED_0000});
    check(!err && r == 0, "pop with push on empty returns zero");
    rd(A_EVT_STATUS, r);
    check(r[5:0] == 1, $sformatf("push stored on empty, count %0d", r[5:0]));
    check_pop_source("empty push and pop");

    // fill to 32, then push and pop in one cycle on a full FIFO
    for (int k = 0; k < 8; k++) begin
      source_burst(4'hF, 1);
      idle(8);
    end
    rd(A_EVT_STATUS, r);
    check(r[5:0] == 32 && !r[8], $sformatf("full, count %0d", r[5:0]));
    rd(A_EVT_HEAD, r);
    hook_src_setup = 4'b0100;
    apb(1'b0, A_EVT_DATA, 0, 0, d, err, ws);
    check(d == sent[int'(r[7:4])-1][0].data, "pop on full returns the head");
    void'(sent[int'(r[7:4])-1].pop_front());
    sent[2].push_back('{8'h3F, 16'hA000, 32'h5EED_0002});
    rd(A_EVT_STATUS, r);
    check(r[5:0] == 32 && !r[8], "push and pop on full: still full, no overflow");
    rd(A_EVT_DROPS, r);
    check(r == 0, "no drop");

    // push and pop in one cycle in the middle
    check_pop_source("drain one");
    hook_src_setup = 4'b1000;
    rd(A_EVT_HEAD, r);
    apb(1'b0, A_EVT_DATA, 0, 0, d, err, ws);
    check(d == sent[int'(r[7:4])-1][0].data, "mid pop returns the head");
    void'(sent[int'(r[7:4])-1].pop_front());
    sent[3].push_back('{8'h4F, 16'hA000, 32'h5EED_0003});
    rd(A_EVT_STATUS, r);
    check(r[5:0] == 31, $sformatf("mid push and pop keeps the count, %0d", r[5:0]));

    // overflow
    source_burst(4'hF, 1);
    idle(10);
    rd(A_EVT_DROPS, r);
    check(r == 3, $sformatf("3 events dropped, counted %0d", r));
    rd(A_INT_STATUS, r);
    check(r[INT_EVT_OVERFLOW], "overflow flag");
    rd(A_EVT_STATUS, r);
    check(r[5:0] == 32 && r[8], "EVT_STATUS overflow copy");
    apb(1'b1, A_EVT_DROPS, 0, 4'hF, r, err, ws);
    check(err, "EVT_DROPS write refused");
    idle(4);
    rd(A_EVT_DROPS, r);
    check(r == 4, $sformatf("the refusal event dropped on a full FIFO, counted %0d", r));
    wr(A_INT_STATUS, 32'h2);
    rd(A_INT_STATUS, r);
    check(!r[INT_EVT_OVERFLOW], "overflow flag cleared");
    rd(A_EVT_DROPS, r);
    check(r == 0, "drops cleared with the flag");

    // empty the FIFO, checking the order of each source
    v = 1'b1;
    n_pop = 0;
    while (v) begin
      pop(v, c, s, d);
      if (v) n_pop++;
    end
    check(n_pop == 32, $sformatf("popped %0d after overflow", n_pop));
    for (int i = 0; i < 4; i++) sent[i].delete();

    // safe-state entry cause, W1C and the registered irq
    wr(A_INT_STATUS, 32'h3F);
    @(negedge clk);
    chk_safe = 1'b0;
    idle(2);
    chk_safe = 1'b1;
    idle(1);
    rd(A_INT_STATUS, r);
    check(r[INT_SAFE_ENTRY], "SAFE_ENTRY");
    wr(A_INT_ENABLE, 32'h0);
    @(negedge clk);
    check(!irq, "irq low when disabled");
    wr(A_INT_ENABLE, 32'h4);
    @(negedge clk);
    check(irq, "irq for SAFE_ENTRY");
    wr(A_INT_STATUS, 32'h4);
    @(negedge clk);
    @(negedge clk);
    check(!irq, "irq low after W1C");

    // sustained load: every source at four per 21 cycles, refused accesses
    // and pops in between; nothing may be lost without being counted
    pushed = 0;
    n_pop  = 0;
    n_own  = 0;
    wr(A_INT_STATUS, 32'h2);
    fork
      begin
        for (int k = 0; k < 40; k++) begin
          source_burst(4'hF, 4);
          idle(16);
        end
      end
      begin
        for (int k = 0; k < 60; k++) begin
          apb(1'b1, A_FEATURE, 0, 4'hF, r, err, ws);
          if (err) n_own++;
          pop(v, c, s, d);
          if (v) n_pop++;
        end
      end
    join
    idle(40);
    v = 1'b1;
    while (v) begin
      pop(v, c, s, d);
      if (v) n_pop++;
    end
    rd(A_EVT_DROPS, drops);
    check(n_own == 60, "every refused access completed");
    check(n_pop + int'(drops) == pushed + n_own, $sformatf(
          "events: %0d pushed, %0d own, %0d popped, %0d dropped", pushed, n_own, n_pop, drops));
    for (int i = 0; i < 4; i++) sent[i].delete();

    // reset empties the FIFO
    source_burst(4'hF, 2);
    idle(10);
    reset_dut();
    rd(A_EVT_STATUS, r);
    check(r == 0, "reset empties the FIFO");
    rd(A_EVT_DROPS, r);
    check(r == 0, "reset clears the drop count");
  endtask

  // ==========================================================================
  // Test: safe-state clears as fast as APB allows, checker events kept
  // ==========================================================================
  localparam logic [7:0] EV_SAFE_ENTRY = 8'h05;
  localparam logic [7:0] EV_SAFE_CLEAR = 8'h0D;
  localparam logic [7:0] EV_CHK_FAIL = 8'h0F;
  localparam logic [7:0] CAUSE_RESET = 8'h40;
  localparam int CAUSE_BITS = 6;
  localparam int CHK_QUEUE = 3;
  localparam int CHK_II = 16;
  localparam int CLEAR_ROUNDS = 120;
  localparam int CLEARS_PER_ROUND = 3;

  // Checker event model, written from the checker's event rules: a clear
  // goes ahead of a failure and an entry of its cycle, the newest waiting
  // event that stays takes a merge of its own code, three events wait, one
  // leaves per cycle and is on the port a cycle later.
  bit          chkm_on;
  logic [ 7:0] chkm_cause;
  bit          chkm_safe;
  logic [ 7:0] chkm_detect;
  bit          chkm_fail;
  ev_t         chkm_queue     [$];
  ev_t         chkm_sent      [$];
  int          chkm_seq;
  int          chkm_overflow;

  always @(posedge clk) begin
    if (chkm_on) begin
      logic [7:0] kept, entry;
      bit clear_valid;
      ev_t head;
      ev_t ev;
      logic [7:0] tail;

      kept        = safe_clear ? 8'h00 : chkm_cause;
      entry       = chkm_detect & ~kept;
      clear_valid = safe_clear && (chkm_cause != 8'h00);

      // head leaves
      src_valid[2] <= 1'b0;
      if (chkm_queue.size() != 0) begin
        head = chkm_queue.pop_front();
        src_valid[2] <= 1'b1;
        src_code[2]  <= head.code;
        src_seq[2]   <= head.seq;
        src_data[2]  <= head.data;
        chkm_sent.push_back(head);
      end
      tail = (chkm_queue.size() != 0) ? chkm_queue[$].code : 8'h00;

      // raised events in take-effect order
      if (clear_valid) begin
        if (tail == EV_SAFE_CLEAR) begin
          chkm_queue[$].data |= 32'(chkm_cause);
        end else begin
          ev = '{EV_SAFE_CLEAR, 16'(chkm_seq), 32'(chkm_cause)};
          chkm_seq++;
          chkm_queue.push_back(ev);
        end
      end
      if (chkm_fail) begin
        ev = '{EV_CHK_FAIL, 16'(chkm_seq), 32'h0001_0000 | 32'(chkm_seq & 16'hFFFF)};
        chkm_seq++;
        chkm_queue.push_back(ev);
      end
      if (entry != 8'h00) begin
        if (!clear_valid && !chkm_fail && tail == EV_SAFE_ENTRY) begin
          chkm_queue[$].data |= 32'(entry);
        end else begin
          ev = '{EV_SAFE_ENTRY, 16'(chkm_seq), 32'(entry)};
          chkm_seq++;
          chkm_queue.push_back(ev);
        end
      end
      if (chkm_queue.size() > CHK_QUEUE) chkm_overflow++;

      chkm_safe  = safe_clear ? (chkm_detect != 8'h00) : (chkm_safe || chkm_detect != 8'h00);
      chkm_cause = kept | chkm_detect;
      chk_safe  <= chkm_safe;
      chk_cause <= chkm_cause;
    end
  end

  // Causes: a new one in the cycle of every clear, more in the two cycles
  // after it, and a failing record now and then, at least 16 cycles apart.
  bit  cause_on;
  int  since_fail;
  int  clear_pulses;

  function automatic logic [7:0] fresh_bit(input logic [7:0] set);
    logic [7:0] free;
    int pick;
    free = ~set & 8'((1 << CAUSE_BITS) - 2);
    if (free == 8'h00) return 8'h00;
    do pick = $urandom_range(CAUSE_BITS - 1, 1); while (!free[pick]);
    return 8'(1) << pick;
  endfunction

  initial begin : cause_driver
    int after;
    after = 99;
    since_fail = CHK_II;
    forever begin
      @(negedge clk);
      chkm_detect = 8'h00;
      chkm_fail   = 1'b0;
      if (cause_on) begin
        if (safe_clear) begin
          clear_pulses++;
          after = 0;
          chkm_detect = fresh_bit(8'h00);
        end else if (after < 3 && $urandom_range(1) == 1) begin
          chkm_detect = fresh_bit(chkm_cause);
        end
        if (after < 3 && since_fail >= CHK_II && $urandom_range(3) == 0) begin
          chkm_fail   = 1'b1;
          chkm_detect = chkm_detect | 8'h01;
          since_fail  = 0;
        end
      end
      after++;
      since_fail++;
    end
  end

  // cycles in which a checker event moves beside another unit's
  int second_moves;

  always @(posedge clk) begin
    if (chkm_on && dut.u_evt.mbt_reg_src_pop[2] && (dut.u_evt.mbt_reg_src_pop & 4'b1011) != 4'h0) begin
      second_moves <= second_moves + 1;
    end
  end

  // other unit sources: four events each in four cycles, the highest rate
  ev_t unit_sent[3][$];

  task automatic unit_burst(input int offset);
    idle(offset);
    for (int k = 0; k < 4; k++) begin
      @(negedge clk);
      for (int i = 0; i < 3; i++) begin
        int s;
        s = (i == 2) ? 3 : i;
        src_valid[s] = 1'b1;
        src_code[s]  = 8'(8'h10 << i) + 8'(k);
        src_seq[s]   = 16'(pushed);
        src_data[s]  = $urandom();
        unit_sent[i].push_back('{src_code[s], src_seq[s], src_data[s]});
        pushed++;
      end
    end
    @(negedge clk);
    src_valid[0] = 1'b0;
    src_valid[1] = 1'b0;
    src_valid[3] = 1'b0;
  endtask

  task automatic test_clear_events();
    logic [31:0] r;
    bit err, v;
    int ws, clears;
    logic [ 7:0] c;
    logic [15:0] s;
    logic [31:0] d;
    logic [ 7:0] log_cause;
    int chk_popped;

    pushed        = 0;
    chkm_seq      = 0;
    chkm_overflow = 0;
    chkm_cause    = CAUSE_RESET;
    chkm_safe     = 1'b1;
    chkm_detect   = 8'h00;
    chkm_fail     = 1'b0;
    clear_pulses  = 0;
    second_moves  = 0;
    log_cause     = CAUSE_RESET;
    chk_popped    = 0;
    clears        = 0;
    @(negedge clk);
    chkm_on  = 1'b1;
    cause_on = 1'b1;

    for (int round = 0; round < CLEAR_ROUNDS; round++) begin
      // back-to-back clears against the other units at their highest rate
      fork
        unit_burst($urandom_range(4));
        for (int k = 0; k < CLEARS_PER_ROUND; k++) begin
          apb(1'b1, A_CMD, CMD_SAFE_CLEAR, 4'hF, r, err, ws);
          check(!err, "safe clear refused");
          check(ws == 1, $sformatf("safe clear took %0d wait states", ws));
          clears++;
        end
      join

      // quiet, then read the whole log
      idle(8);
      v = 1'b1;
      while (v) begin
        pop(v, c, s, d);
        if (!v) break;
        if (c[7:4] == 4'h0) begin
          chk_popped++;
          if (chkm_sent.size() == 0) begin
            check(0, $sformatf("round %0d: checker event %02h not raised", round, c));
            continue;
          end
          check(c == chkm_sent[0].code && s == chkm_sent[0].seq && d == chkm_sent[0].data,
                $sformatf("round %0d: checker event %02h %04h %08h, expected %02h %04h %08h",
                          round, c, s, d, chkm_sent[0].code, chkm_sent[0].seq,
                          chkm_sent[0].data));
          if (c == EV_SAFE_CLEAR) begin
            check(d[7:0] == log_cause, $sformatf("round %0d: clear of %02h, log shows %02h",
                                                  round, d[7:0], log_cause));
            log_cause = 8'h00;
          end else if (c == EV_SAFE_ENTRY) begin
            check((d[7:0] & log_cause) == 8'h00, $sformatf(
                  "round %0d: entry %02h of bits the log shows set (%02h)", round, d[7:0],
                  log_cause));
            log_cause |= d[7:0];
          end
          void'(chkm_sent.pop_front());
        end else begin
          int i;
          i = (c[7:4] == 4'h1) ? 0 : (c[7:4] == 4'h2) ? 1 : 2;
          if (unit_sent[i].size() == 0) begin
            check(0, $sformatf("round %0d: unit event %02h not raised", round, c));
            continue;
          end
          check(c == unit_sent[i][0].code && s == unit_sent[i][0].seq &&
                d == unit_sent[i][0].data, $sformatf("round %0d: unit source %0d order", round,
                                                     i));
          void'(unit_sent[i].pop_front());
        end
      end

      // the log agrees with the checker once it is quiet
      check(chkm_queue.size() == 0 && chkm_sent.size() == 0, $sformatf(
            "round %0d: %0d checker events missing from the log", round,
            chkm_queue.size() + chkm_sent.size()));
      check(log_cause == chkm_cause && (log_cause != 8'h00) == chk_safe, $sformatf(
            "round %0d: log ends on %02h, cause %02h, safe %0d", round, log_cause, chkm_cause,
            chk_safe));
      for (int i = 0; i < 3; i++) begin
        check(unit_sent[i].size() == 0, $sformatf("round %0d: unit source %0d events missing",
                                                  round, i));
        unit_sent[i].delete();
      end
      rd(A_EVT_DROPS, r);
      check(r == 0, $sformatf("round %0d: %0d events dropped", round, r));
      if (r != 0 || errors > 20) break;
    end

    cause_on = 1'b0;
    idle(8);
    chkm_on = 1'b0;
    check(clear_pulses == clears, $sformatf("%0d clears written, %0d pulses", clears,
                                            clear_pulses));
    check(chkm_overflow == 0, "checker model queue above three events");
    check(second_moves > 0, "the checker's queue never moved a second event");
    rd(A_INT_STATUS, r);
    check(!r[INT_EVT_OVERFLOW], "overflow flag set");
    $display("clears %0d, checker events %0d, second moves %0d", clears, chk_popped,
             second_moves);
  endtask

  // ==========================================================================
  // Statistics
  // ==========================================================================
  localparam logic [15:0] A_STAT_BASE = 16'h0400;
  localparam int STAT_WORDS = 20;
  localparam logic [7:0] EV_ROT_CLOSE = 8'h10;
  localparam logic [7:0] EV_RUNT = 8'h03;
  localparam int INT_ROT_CLOSE = 6;
  localparam int PARTIAL_GAP = 16;
  localparam int HEAT_DELAY = 4;

  // record fields and flags
  localparam int FLAGS_LSB = 280;
  localparam int MAFIN_LSB = 264;
  localparam int METRIC_LSB = 200;
  localparam int FLG_PRED_ONLY = 0;
  localparam int FLG_REF_ONLY = 1;
  localparam int FLG_CAP_CUT = 3;
  localparam int FLG_CRC_BAD = 6;
  localparam int FLG_FRAME_ERR = 7;
  localparam int FLG_ROT_START = 8;
  localparam int FLG_OPP_USED = 10;
  localparam int FLG_FIT_USED = 11;
  localparam int FLG_ECG_REDUCED = 15;

  // 16-bit counters, in the order of the snapshot words
  typedef enum int {
    N_VIEWS,
    N_CRC_BAD,
    N_FRAME_ERR,
    N_RUNTS,
    N_FRAMES_NEW,
    N_RESENDS,
    N_ACKS_LATE,
    N_ACKS_UNKNOWN,
    N_RB_MISMATCH,
    N_SAFE_ENTRIES,
    N_PRED_ONLY,
    N_REF_ONLY,
    N_OPP_USED,
    N_FIT_USED,
    N_CAP_CUTS,
    N_BOUND_MAX,
    N_BOUND_POWER,
    N_BOUND_HEAT,
    N_BOUND_BUDGET,
    N_BOUND_FLOOR,
    N_ECG_R_WAVES,
    N_ECG_IGNORED,
    N_ECG_SUSPENDS,
    N_ECG_REDUCED,
    N_COUNTERS
  } counter_t;

  typedef struct {
    int unsigned     count[N_COUNTERS];
    int unsigned     ma_min;
    int unsigned     ma_max;
    longint unsigned ma_sum;
    int unsigned     metric_max;
    longint unsigned metric_sum;
    longint unsigned heat_lim;
    longint unsigned heat_chk;
    bit              head;
    bit              tail;
  } rotation_t;

  // Reference of the statistics section, written from the specification. It
  // runs at every rising edge, after the testbench has driven the inputs of
  // the cycle that the edge ends. Of the unit's outputs it reads only
  // mbt_reg_enable and the completion of CMD writes, and it checks the rise
  // and fall of mbt_reg_enable against the ENABLE and DISABLE decisions.
  rotation_t          s_live;
  rotation_t          s_snap;
  int unsigned        s_live_records;
  int unsigned        s_rotations;
  logic        [31:0] s_exp_rd;
  bit                 s_exp_valid;
  logic        [31:0] s_close_data     [$];
  int                 s_closes;
  int                 s_closes_checked;
  int                 s_partials;
  int                 s_reads_at_close;
  longint             s_close_gap;

  longint             s_cycle;
  longint             s_last_close;
  longint             s_last_record;
  bit                 s_rec_seen;
  bit                 s_rec_pending;
  logic        [15:0] s_rec_flags;
  logic        [15:0] s_rec_mafin;
  logic        [15:0] s_rec_metric;
  longint             s_heat_due       [$];
  bit                 s_safe_before;
  bit                 s_enable_before;
  bit                 s_setup_before;
  longint             s_enable_due;
  longint             s_disable_at;

  function automatic rotation_t rotation_cleared();
    rotation_t z;
    foreach (z.count[i]) z.count[i] = 0;
    z.ma_min     = 16'hFFFF;
    z.ma_max     = 0;
    z.ma_sum     = 0;
    z.metric_max = 0;
    z.metric_sum = 0;
    z.heat_lim   = 0;
    z.heat_chk   = 0;
    z.head       = 1'b0;
    z.tail       = 1'b0;
    return z;
  endfunction

  function automatic rotation_t rotation_zero();
    rotation_t z;
    z        = rotation_cleared();
    z.ma_min = 0;
    return z;
  endfunction

  function automatic void count_up(input counter_t which);
    if (s_live.count[which] < 16'hFFFF) s_live.count[which]++;
  endfunction

  function automatic longint unsigned add32(input longint unsigned sum, input longint unsigned v);
    return (sum + v > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : sum + v;
  endfunction

  function automatic logic [31:0] pair(input int unsigned low, input int unsigned high);
    return {high[15:0], low[15:0]};
  endfunction

  function automatic logic [31:0] snapshot_word(input int w);
    case (w)
      0: return s_rotations;
      1: return {30'd0, s_snap.tail, s_snap.head};
      2: return pair(s_snap.count[N_VIEWS], s_snap.count[N_CRC_BAD]);
      3: return pair(s_snap.count[N_FRAME_ERR], s_snap.count[N_RUNTS]);
      4: return pair(s_snap.count[N_FRAMES_NEW], s_snap.count[N_RESENDS]);
      5: return pair(s_snap.count[N_ACKS_LATE], s_snap.count[N_ACKS_UNKNOWN]);
      6: return pair(s_snap.count[N_RB_MISMATCH], s_snap.count[N_SAFE_ENTRIES]);
      7: return pair(s_snap.count[N_PRED_ONLY], s_snap.count[N_REF_ONLY]);
      8: return pair(s_snap.count[N_OPP_USED], s_snap.count[N_FIT_USED]);
      9: return pair(s_snap.count[N_CAP_CUTS], s_snap.count[N_BOUND_MAX]);
      10: return pair(s_snap.count[N_BOUND_POWER], s_snap.count[N_BOUND_HEAT]);
      11: return pair(s_snap.count[N_BOUND_BUDGET], s_snap.count[N_BOUND_FLOOR]);
      12: return pair(s_snap.ma_min, s_snap.ma_max);
      13: return s_snap.ma_sum[31:0];
      14: return s_snap.heat_lim[31:0];
      15: return s_snap.heat_chk[31:0];
      16: return pair(s_snap.metric_max, 0);
      17: return s_snap.metric_sum[31:0];
      18: return pair(s_snap.count[N_ECG_R_WAVES], s_snap.count[N_ECG_IGNORED]);
      19: return pair(s_snap.count[N_ECG_SUSPENDS], s_snap.count[N_ECG_REDUCED]);
      default: return 32'h0;
    endcase
  endfunction

  function automatic void close_rotation(input bit partial, input bit read_now);
    s_snap      = s_live;
    s_snap.tail = partial;
    s_rotations++;
    s_close_data.push_back({partial, s_live.head, s_rotations[29:0]});
    s_closes++;
    if (partial) s_partials++;
    if (read_now) s_reads_at_close++;
    s_close_gap    = s_cycle - s_last_close;
    s_last_close   = s_cycle;
    s_live         = rotation_cleared();
    s_live_records = 0;
  endfunction

  function automatic void count_record(input logic [15:0] flags, input logic [15:0] mafin,
                                       input logic [15:0] metric);
    if (s_live_records == 0) s_live.head = !flags[FLG_ROT_START];
    s_live_records++;
    count_up(N_VIEWS);
    if (flags[FLG_CRC_BAD]) count_up(N_CRC_BAD);
    if (flags[FLG_FRAME_ERR]) count_up(N_FRAME_ERR);
    if (flags[FLG_PRED_ONLY]) count_up(N_PRED_ONLY);
    if (flags[FLG_REF_ONLY]) count_up(N_REF_ONLY);
    if (flags[FLG_OPP_USED]) count_up(N_OPP_USED);
    if (flags[FLG_FIT_USED]) count_up(N_FIT_USED);
    if (flags[FLG_CAP_CUT]) count_up(N_CAP_CUTS);
    case (flags[14:12])
      3'd1: count_up(N_BOUND_MAX);
      3'd2: count_up(N_BOUND_POWER);
      3'd3: count_up(N_BOUND_HEAT);
      3'd4: count_up(N_BOUND_BUDGET);
      3'd5: count_up(N_BOUND_FLOOR);
      default: ;
    endcase
    if (ECG != 0 && flags[FLG_ECG_REDUCED]) count_up(N_ECG_REDUCED);
    if (mafin < s_live.ma_min) s_live.ma_min = mafin;
    if (mafin > s_live.ma_max) s_live.ma_max = mafin;
    s_live.ma_sum = add32(s_live.ma_sum, mafin);
    if (!flags[FLG_CRC_BAD] && !flags[FLG_FRAME_ERR]) begin
      if (metric > s_live.metric_max) s_live.metric_max = metric;
      s_live.metric_sum = add32(s_live.metric_sum, metric);
    end
  endfunction

  function automatic void stats_reset();
    s_live         = rotation_cleared();
    s_snap         = rotation_zero();
    s_live_records = 0;
    s_rotations    = 0;
    s_rec_seen     = 1'b0;
    s_rec_pending  = 1'b0;
    s_heat_due.delete();
    s_safe_before   = 1'b1;
    s_enable_before = 1'b0;
    s_setup_before  = 1'b0;
    s_enable_due    = -1;
    s_disable_at    = -1;
    s_close_data.delete();
    s_closes_checked = s_closes;
  endfunction

  initial begin
    s_closes         = 0;
    s_partials       = 0;
    s_reads_at_close = 0;
    s_close_gap      = 0;
    s_last_close     = 0;
    s_cycle          = 0;
    s_exp_valid      = 1'b0;
    stats_reset();
  end

  always @(posedge clk) begin : stats_reference
    bit decided;
    bit read_now;
    bit drained;
    bit full_close;
    bit partial_close;
    logic [15:0] word;

    s_cycle++;
    if (!rst_n) begin
      stats_reset();
    end else begin
      // A command is decided in the cycle before it completes. Its decision
      // can wait behind a refusal event, so it is taken at the completion.
      if (psel && penable && pready && !pslverr && pwrite && paddr[15:2] == A_CMD[15:2]) begin
        if (pwdata == CMD_DISABLE) begin
          s_disable_at = s_cycle - 1;
          s_enable_due = -1;
        end else if (pwdata == CMD_ENABLE) begin
          s_enable_due = s_cycle - 1 + VAL_LAT;
        end
      end

      // enable edge of the previous cycle, clear as of that edge
      if (reg_enable && !s_enable_before) begin
        check(s_enable_due == s_cycle - 1, "mbt_reg_enable rose without a passing validation");
        s_live         = rotation_cleared();
        s_live_records = 0;
        s_enable_due   = -1;
      end
      if (!reg_enable && s_enable_before) begin
        check(s_disable_at == s_cycle - 1, "mbt_reg_enable fell without a DISABLE");
      end
      if (reg_enable && s_disable_at == s_cycle - 1) begin
        check(1'b0, "mbt_reg_enable still high after a DISABLE");
      end

      // APB decision of this cycle
      decided  = psel && penable && s_setup_before;
      read_now = 1'b0;
      if (decided && !pwrite && paddr >= A_STAT_BASE && paddr < A_STAT_BASE + 16'(4 * STAT_WORDS))
      begin
        word        = (paddr - A_STAT_BASE) >> 2;
        s_exp_rd    = snapshot_word(int'(word));
        s_exp_valid = 1'b1;
        read_now    = 1'b1;
      end

      // heat of a record four cycles after it reached the link
      while (s_heat_due.size() != 0 && s_heat_due[0] <= s_cycle) begin
        if (lim_heat > s_live.heat_lim) s_live.heat_lim = lim_heat;
        if (chk_heat > s_live.heat_chk) s_live.heat_chk = chk_heat;
        void'(s_heat_due.pop_front());
      end

      // closes
      drained = !ing_busy && ing_seq_next == glk_seq_next;
      full_close = s_rec_pending && s_rec_flags[FLG_ROT_START] && s_live_records != 0;
      partial_close = !reg_enable && drained && !rec_valid && s_rec_seen &&
          s_cycle >= s_last_record + PARTIAL_GAP && s_live_records != 0;
      if (full_close || partial_close) close_rotation(partial_close, read_now);

      // record of the previous cycle
      if (s_rec_pending) begin
        count_record(s_rec_flags, s_rec_mafin, s_rec_metric);
        s_rec_pending = 1'b0;
      end

      // facts of this cycle
      if (src_valid[0] && src_code[0] == EV_RUNT) count_up(N_RUNTS);
      if (new_offer && cmd_tready) count_up(N_FRAMES_NEW);
      if (resend_offer && cmd_tready) count_up(N_RESENDS);
      if (ack_late) count_up(N_ACKS_LATE);
      if (ack_unknown) count_up(N_ACKS_UNKNOWN);
      if (rb_mismatch && RB != 0) count_up(N_RB_MISMATCH);
      if (chk_safe && !s_safe_before) count_up(N_SAFE_ENTRIES);
      if (ECG != 0 && ecg_r_accepted) count_up(N_ECG_R_WAVES);
      if (ECG != 0 && ecg_edge_ignored) count_up(N_ECG_IGNORED);
      if (ECG != 0 && ecg_suspend) count_up(N_ECG_SUSPENDS);
      s_safe_before = chk_safe;

      // record reaching the link in this cycle
      if (rec_valid) begin
        s_rec_pending = 1'b1;
        s_rec_flags   = rec[FLAGS_LSB+:16];
        s_rec_mafin   = rec[MAFIN_LSB+:16];
        s_rec_metric  = rec[METRIC_LSB+:16];
        s_rec_seen    = 1'b1;
        s_last_record = s_cycle;
        s_heat_due.push_back(s_cycle + HEAT_DELAY);
      end

      s_enable_before = reg_enable;
      s_setup_before  = psel && !penable;
    end
  end

  // --------------------------------------------------------------------------
  // Statistics stimulus
  // --------------------------------------------------------------------------
  bit facts_on;
  bit ecg_facts_on;
  bit ecg_flags_on;
  bit ecg_force;
  int fact_rate;

  initial begin : fact_driver
    facts_on     = 1'b0;
    ecg_facts_on = 1'b0;
    ecg_flags_on = 1'b0;
    ecg_force    = 1'b0;
    fact_rate    = 8;
    forever begin
      @(negedge clk);
      ecg_r_accepted   = ecg_force || (ecg_facts_on && ($urandom_range(fact_rate - 1) == 0));
      ecg_edge_ignored = ecg_force || (ecg_facts_on && ($urandom_range(2 * fact_rate - 1) == 0));
      ecg_suspend      = ecg_force || (ecg_facts_on && ($urandom_range(2 * fact_rate - 1) == 0));
      new_offer    = facts_on && ($urandom_range(fact_rate - 1) == 0);
      resend_offer = facts_on && !new_offer && ($urandom_range(4 * fact_rate - 1) == 0);
      cmd_tready   = !facts_on || ($urandom_range(3) != 0);
      ack_late     = facts_on && ($urandom_range(4 * fact_rate - 1) == 0);
      ack_unknown  = facts_on && ($urandom_range(4 * fact_rate - 1) == 0);
      rb_mismatch  = facts_on && RB != 0 && ($urandom_range(2 * fact_rate - 1) == 0);
      if (facts_on && $urandom_range(63) == 0) chk_safe = !chk_safe;
      if (facts_on && $urandom_range(255) == 0) begin
        src_valid[0] = 1'b1;
        src_code[0]  = ($urandom_range(3) == 0) ? 8'h01 : EV_RUNT;
        src_seq[0]   = ing_seq_next;
        src_data[0]  = 32'd5;
      end else begin
        src_valid[0] = 1'b0;
      end
    end
  end

  task automatic new_heat();
    lim_heat = $urandom_range(32'h3FFF_FFFF);
    chk_heat = $urandom_range(32'h3FFF_FFFF);
  endtask

  // One record at the link. Both heats take a new value in every cycle from
  // r to r + 5, so that a maximum taken in any cycle other than r + 4 differs.
  task automatic send_record(input bit rot_start, input logic [15:0] ma, input int gap);
    logic [15:0] flags;
    flags = 16'($urandom()) & 16'h7CDB;
    if (ecg_flags_on) flags[FLG_ECG_REDUCED] = 1'($urandom_range(1));
    flags[FLG_ROT_START] = rot_start;
    if ($urandom_range(7) == 0) flags[14:12] = 3'd6 + 3'($urandom_range(1));
    @(negedge clk);
    rec_valid = 1'b1;
    rec = '0;
    rec[FLAGS_LSB+:16] = flags;
    rec[MAFIN_LSB+:16] = ma;
    rec[METRIC_LSB+:16] = 16'($urandom());
    new_heat();
    repeat (4) begin
      @(negedge clk);
      rec_valid = 1'b0;
      new_heat();
    end
    if (gap > 0) begin
      @(negedge clk);
      new_heat();
      repeat (gap - 1) @(negedge clk);
    end
  endtask

  task automatic send_rotation(input int views, input bit start);
    for (int i = 0; i < views; i++) begin
      send_record(start && (i == 0), 16'($urandom()), $urandom_range(12));
    end
  endtask

  task automatic rd_stat(input int w, input string what);
    logic [31:0] r;
    s_exp_valid = 1'b0;
    rd(A_STAT_BASE + 16'(4 * w), r);
    check(s_exp_valid, {what, ": read not seen by the model"});
    check(r == s_exp_rd, $sformatf(
          "%s: statistics word %0d reads %08h, expected %08h", what, w, r, s_exp_rd));
  endtask

  task automatic check_snapshot(input string what);
    for (int w = 0; w < STAT_WORDS; w++) rd_stat(w, what);
  endtask

  // every close event so far, in order, among the other events
  task automatic check_close_events(input string what);
    bit v;
    logic [7:0] c;
    logic [15:0] sq;
    logic [31:0] d;
    logic [31:0] r;
    v = 1'b1;
    while (v) begin
      pop(v, c, sq, d);
      if (v && c == EV_ROT_CLOSE) begin
        check(s_close_data.size() != 0, {what, ": close event not expected"});
        if (s_close_data.size() != 0) begin
          check(d == s_close_data[0], $sformatf(
                "%s: close event data %08h, expected %08h", what, d, s_close_data[0]));
          void'(s_close_data.pop_front());
        end
      end
    end
    check(s_close_data.size() == 0, $sformatf(
          "%s: %0d close events missing", what, s_close_data.size()));
    rd(A_INT_STATUS, r);
    check(r[INT_ROT_CLOSE] == (s_closes != s_closes_checked), {what, ": ROT_CLOSE interrupt cause"
          });
    s_closes_checked = s_closes;
    wr(A_INT_STATUS, 32'h7E);
  endtask

  task automatic test_stats();
    bit passed;
    logic [31:0] r;
    int closes;

    // reset values
    check_snapshot("after reset");

    baseline();
    load_set();
    wr(A_INT_ENABLE, 32'h40);
    do_enable("stats enable", passed);
    check(passed, "stats enable passed");

    // head rotation, then complete rotations with facts on every cycle
    facts_on = 1'b1;
    send_rotation(7, 1'b0);
    send_rotation(9, 1'b1);
    check(irq, "interrupt on the first close");
    check_snapshot("head rotation");
    check_close_events("head rotation");
    for (int k = 0; k < 6; k++) begin
      send_rotation(4 + $urandom_range(12), 1'b1);
      check_snapshot($sformatf("rotation %0d", k));
      check_close_events($sformatf("rotation %0d", k));
    end

    // reads decided around the cycle of a close
    for (int off = 0; off < 8; off++) begin
      fork
        send_record(1'b1, 16'($urandom()), 4);
        begin
          repeat (off) @(negedge clk);
          rd_stat(off % 3 == 0 ? 0 : 2 + off, "read near a close");
        end
      join
      send_rotation(3, 1'b0);
    end
    check(s_reads_at_close != 0, "a statistics read decided in a close cycle");
    check_close_events("reads near a close");

    // a commit completing at the edge of a close enters the FIFO first
    facts_on = 1'b0;
    check_close_events("before the commit");
    do_commit("stats commit", passed);
    check(passed, "stats commit passed");
    attach_now();
    fork
      send_record(1'b1, 16'($urandom()), 4);
      begin
        repeat (2) @(negedge clk);
        glk_done = 1'b1;
        @(negedge clk);
        glk_done = 1'b0;
      end
    join
    m_commits++;
    m_attached = 1'b0;
    begin
      bit v;
      logic [7:0] c;
      logic [15:0] sq;
      logic [31:0] d;
      pop(v, c, sq, d);
      check(v && c == EV_COMMIT_DONE, $sformatf("commit done first, got %02h", c));
      pop(v, c, sq, d);
      check(v && c == EV_ROT_CLOSE, $sformatf("close after the commit done, got %02h", c));
      if (v && c == EV_ROT_CLOSE && s_close_data.size() != 0) begin
        check(d == s_close_data[0], "close event data at the commit");
        void'(s_close_data.pop_front());
      end
    end
    check_close_events("commit and close");
    facts_on = 1'b1;

    // disable mid-rotation: partial close after the drain, facts until the
    // next enable are cleared by it
    send_rotation(5, 1'b1);
    disable_block();
    idle(40);
    check(s_partials == 1, "partial close after the disable drain");
    check_snapshot("partial rotation");
    check_close_events("partial rotation");
    idle(200);
    do_enable("stats enable again", passed);
    check(passed, "stats enable again passed");
    send_rotation(6, 1'b0);
    send_rotation(6, 1'b1);
    check_snapshot("after the enable clear");
    check_close_events("after the enable clear");

    // an enable decided less than 16 cycles after the last record reached
    // the link is refused as not drained, and the partial close follows
    send_rotation(4, 1'b1);
    send_record(1'b0, 16'($urandom()), 0);
    disable_block();
    closes = s_partials;
    check(s_live_records != 0, "live set holds records before the drain");
    wr(A_CMD, CMD_ENABLE);
    wait_valid();
    rd(A_VAL_RESULT, r);
    check(r[R_NOT_DRAINED], "enable before the drain refused as not drained");
    rd(A_STATUS, r);
    check(!r[ST_ENABLED], "enable before the drain left the block disabled");
    check(s_partials == closes + 1, "partial close after the refused enable");
    check_snapshot("partial rotation before the refused enable");
    check_close_events("partial rotation before the refused enable");
    do_enable("stats enable after the drain", passed);
    check(passed, "enable after the drain passed");
    send_rotation(3, 1'b0);
    send_rotation(3, 1'b1);
    check_snapshot("enable cleared the records");
    check_close_events("enable clear");

    // saturation: more views than a counter holds, each at the largest setpoint
    facts_on = 1'b0;
    send_record(1'b1, 16'hFFFF, 0);
    closes = s_closes;
    for (int i = 0; i < 65540; i++) send_record(1'b0, 16'hFFFF, 0);
    send_record(1'b1, 16'h0001, 0);
    check(s_closes == closes + 1, "saturated rotation closed");
    check_snapshot("saturated counters and sums");
    check_close_events("saturation");
    facts_on = 1'b1;
    send_rotation(5, 1'b1);
    check_snapshot("after saturation");
    facts_on = 1'b0;
    idle(8);
  endtask

  // A rotation start as the last record of a scan closes the full rotation,
  // and the disable then closes the one-record rotation it opened, 15 cycles
  // later. A close with the event FIFO full drops only its event.
  task automatic test_stats_pair();
    bit passed;
    logic [31:0] drops_before;
    logic [31:0] r;
    int closes;

    baseline();
    load_set();
    wr(A_INT_ENABLE, 32'h40);
    do_enable("pair enable", passed);
    check(passed, "pair enable passed");
    facts_on = 1'b0;
    send_rotation(6, 1'b1);
    closes = s_closes;
    fork
      send_record(1'b1, 16'd1234, 0);
      begin
        @(negedge clk);
        disable_block();
      end
    join
    idle(40);
    check(s_closes == closes + 2, $sformatf("two closes, seen %0d", s_closes - closes));
    check(s_partials == 1, "second close is partial");
    check(s_close_gap == 15, $sformatf("closes %0d cycles apart", s_close_gap));
    check_snapshot("one-record partial rotation");
    check_close_events("close pair");

    // close while the event FIFO is full
    idle(200);
    do_enable("pair enable again", passed);
    check(passed, "pair enable again passed");
    send_rotation(4, 1'b1);
    for (int k = 0; k < 40; k++) begin
      @(negedge clk);
      src_valid[1] = 1'b1;
      src_code[1]  = 8'h21;
      src_seq[1]   = 16'(k);
      src_data[1]  = 32'(k);
    end
    @(negedge clk);
    src_valid[1] = 1'b0;
    idle(4);
    rd(A_EVT_DROPS, drops_before);
    closes = s_closes;
    send_record(1'b1, 16'd777, 8);
    check(s_closes == closes + 1, "close with the FIFO full");
    rd(A_EVT_DROPS, r);
    check(r == drops_before + 1, $sformatf("EVT_DROPS %0d after the close, expected %0d", r,
                                           drops_before + 1));
    rd(A_INT_STATUS, r);
    check(r[INT_ROT_CLOSE] && r[INT_EVT_OVERFLOW], "ROT_CLOSE and EVT_OVERFLOW set");
    check_snapshot("close with the FIFO full");
    // the dropped close event is not expected in the FIFO
    if (s_close_data.size() != 0) void'(s_close_data.pop_back());
    check_close_events("FIFO full at the close");

    // reset one cycle after a record reaches the link, in mid-rotation
    send_rotation(3, 1'b0);
    fork
      send_record(1'b0, 16'd500, 6);
      begin
        @(negedge clk);
        reset_dut();
      end
    join
    check_snapshot("after a reset in mid-rotation");
    rd(A_INT_STATUS, r);
    check(!r[INT_ROT_CLOSE], "ROT_CLOSE clear after reset");
    baseline();
    load_set();
    do_enable("pair enable after reset", passed);
    check(passed, "pair enable after reset passed");
    send_rotation(4, 1'b0);
    send_rotation(3, 1'b1);
    check_snapshot("head rotation after reset");
    check_close_events("head rotation after reset");
    facts_on = 1'b0;
    idle(8);
  endtask

  // The unit sources keep their contract (one event per cycle, four in 21
  // cycles each) and take every FIFO move from the cycle after a full close
  // to the partial close 15 cycles later. The FIFO never fills, so both close
  // events must reach it.
  task automatic test_stats_slot();
    bit passed;
    logic [31:0] r;
    int closes;

    baseline();
    load_set();
    do_enable("slot enable", passed);
    check(passed, "slot enable passed");
    facts_on = 1'b0;
    send_rotation(6, 1'b1);
    drain_events();
    check_close_events("before the close pair");
    closes = s_closes;
    fork
      send_record(1'b1, 16'd1234, 0);
      begin
        @(negedge clk);
        for (int i = 0; i < 16; i++) begin
          @(negedge clk);
          src_valid = 4'h0;
          src_valid[i%4] = 1'b1;
          src_code[i%4]  = 8'h21 + 8'(i % 4);
          src_seq[i%4]   = 16'(i);
          src_data[i%4]  = 32'(i);
        end
        @(negedge clk);
        src_valid = 4'h0;
      end
      begin
        @(negedge clk);
        disable_block();
      end
    join
    idle(40);
    check(s_closes == closes + 2 && s_partials == 1 && s_close_gap == 15,
          "full close and partial close 15 cycles apart");
    rd(A_EVT_STATUS, r);
    check(r[5:0] <= 6'd20, $sformatf("FIFO holds %0d events, never full", r[5:0]));
    rd(A_EVT_DROPS, r);
    check(r == 32'd0, $sformatf("EVT_DROPS %0d with the FIFO never full", r));
    check_close_events("close pair behind unit events");
    idle(8);
  endtask

  // ==========================================================================
  // Test: drain condition after the last record at the link
  // ==========================================================================
  // one record at the link, in cycle r
  task automatic record_at_link(output longint r);
    @(negedge clk);
    rec_valid = 1'b1;
    rec = '0;
    r = longint'(cyc);
    @(negedge clk);
    rec_valid = 1'b0;
  endtask

  // The driver takes one cycle for the setup, so an access started here is
  // decided in cycle r + k.
  task automatic start_for_decision(input longint r, input int k);
    while (longint'(cyc) < r + k - 2) @(negedge clk);
  endtask

  task automatic check_decision(input longint r, input int k, input string what);
    check(longint'(last_decision) - 1 == r + k, $sformatf(
          "%s: decided in cycle r + %0d", what, longint'(last_decision) - 1 - r));
  endtask

  // cycle in which mbt_irq last rose
  longint irq_rise = -1;
  bit     irq_before;

  always @(posedge clk) begin
    if (irq && !irq_before) irq_rise <= longint'(cyc);
    irq_before <= irq;
  end

  // The record closes the live set as a partial rotation at the edge that
  // ends cycle r + 16, so ROT_CLOSE alone raises mbt_irq in cycle r + 18.
  task automatic check_partial_close(input longint r, input string what);
    while (longint'(cyc) < r + 24) @(negedge clk);
    check(irq_rise == r + 18, $sformatf("%s: irq rose in cycle r + %0d", what, irq_rise - r));
    check_close_events(what);
  endtask

  // a write decided in cycle r + k, accepted or refused with the code given
  task automatic write_after_record(input int k, input logic [15:0] a, input logic [31:0] d,
                                    input bit refused, input int code, input string what);
    longint r;
    logic [31:0] rd_data;
    bit err;
    int ws;
    record_at_link(r);
    start_for_decision(r, k);
    apb(1'b1, a, d, 4'hF, rd_data, err, ws);
    check_decision(r, k, what);
    check(err == refused, $sformatf("%s: PSLVERR %0d", what, err));
    if (refused) expect_event(EV_APB_REF, own_apb_data(code, 1'b1, a), what);
    check_partial_close(r, what);
  endtask

  task automatic test_drain();
    longint r;
    logic [31:0] st;
    logic [31:0] vr;
    logic [15:0] exp;
    bit drained;
    bit err;
    int ws;
    int clears;
    int offsets[3];
    int k;
    string what;

    baseline();
    load_set();
    wr(A_INT_ENABLE, 32'(1) << INT_ROT_CLOSE);
    offsets = '{3, 15, 16};
    foreach (offsets[i]) begin
      k = offsets[i];
      drained = k >= 16;

      // status read
      what = $sformatf("STATUS read at r + %0d", k);
      record_at_link(r);
      start_for_decision(r, k);
      apb(1'b0, A_STATUS, 32'h0, 4'h0, st, err, ws);
      check_decision(r, k, what);
      check(!err && st[ST_DRAINED] == drained, $sformatf("%s: DRAINED %0d", what, st[ST_DRAINED]));
      check_partial_close(r, what);

      // static register, gain table
      write_after_record(k, A_NVIEWS, 32'(m.nviews), !drained, REF_STATIC, $sformatf(
                         "static write at r + %0d", k));
      write_after_record(k, 16'h8000, 32'h2A5A_4001, !drained, REF_STATIC, $sformatf(
                         "table write at r + %0d", k));

      // history clear
      clears = n_hist_clear;
      write_after_record(k, A_CMD, CMD_HIST_CLEAR, !drained, REF_COMMAND, $sformatf(
                         "history clear at r + %0d", k));
      check(n_hist_clear == clears + (drained ? 1 : 0), $sformatf(
            "history clear at r + %0d: hist_clear pulses", k));
      if (drained) m_kept = 1'b0;

      // enable, refused as not drained before r + 16
      what = $sformatf("enable at r + %0d", k);
      record_at_link(r);
      start_for_decision(r, k);
      apb(1'b1, A_CMD, CMD_ENABLE, 4'hF, st, err, ws);
      check_decision(r, k, what);
      check(!err, {what, ": command refused"});
      wait_valid();
      exp = model_reasons(1'b0, val_not_drained || m_attached, val_heat);
      check(exp[R_NOT_DRAINED] == !drained, {what, ": drain of the model"});
      rd(A_VAL_RESULT, vr);
      check(vr == (VR_ENABLE | 32'(exp)), $sformatf(
            "%s: VAL_RESULT %08h, expected reasons %04h", what, vr, exp));
      check(reg_enable == (exp == 16'h0), {what, ": enable state"});
      check_partial_close(r, what);
      if (exp == 16'h0) begin
        model_enabled();
        disable_block();
      end
    end
  endtask

  // ==========================================================================
  // Test: commit margin at its widths, aborts and resets in mid-validation
  // ==========================================================================
  // A commit whose limit lies below the limit in force: refused one above its
  // ceiling, armed at it, or refused with no heat when the margin exceeds it.
  task automatic margin_edge(input string what);
    bit passed;
    longint unsigned margin;
    margin = model_margin();
    check(m.heat_limit < m_limit_in_force, {what, ": limit not below the limit in force"});
    load_shadow();
    if (margin > longint'(m.heat_limit)) begin
      set_heat(0, 0);
      do_commit({what, ", margin above the limit"}, passed);
      check(!passed, {what, ": armed with the margin above the limit"});
    end else begin
      set_heat(0, m.heat_limit - 32'(margin) + 1);
      do_commit({what, ", one above the ceiling"}, passed);
      check(!passed, {what, ": armed one above the ceiling"});
      set_heat(m.heat_limit - 32'(margin), 0);
      do_commit({what, ", at the ceiling"}, passed);
      check(passed && commit_armed, {what, ": not armed at the ceiling"});
      wr(A_CMD, CMD_CANCEL);
    end
    set_heat(0, 0);
  endtask

  // the widest kV, max and k_heat, with a small min and fallback
  function automatic void widest_set(input int shift);
    m.kv[0] = 255;
    m.kmin[0] = 16;
    m.kmax[0] = 16'hFFFF;
    m.kheat = 16'hFFFF;
    m.shift = 6'(shift);
    m.kcool = 32'hFFFF_FFFF;
    m.fallback = 16;
    m.heat_limit = 32'hFFFF_FFFF;
  endfunction

  // An enable at the heat limit given, after the whole set or only the
  // shadow set is written. The model must give the reasons first, so a case
  // that misses them fails even when the design agrees with the model.
  task automatic cool_case(input string what, input logic [31:0] limit, input bit whole_set,
                           input logic [15:0] reasons);
    logic [15:0] exp;
    bit passed;

    // stimulus
    m.heat_limit = limit;
    if (whole_set) load_set();
    else load_shadow();

    // expectation of the model, then the validation against it
    exp = model_reasons(1'b0, 1'b0, heat_now());
    check(exp == reasons, $sformatf("%s: case gives reasons %04h, expected %04h", what, exp,
                                    reasons));
    do_enable({"enable, ", what}, passed);
    if (passed) disable_block();
  endtask

  task automatic test_commit_margin();
    bit passed, err;
    logic [31:0] r, vr_before;
    int ws;
    int unsigned t_dec;
    longint unsigned heat_top;
    longint unsigned heat_low;
    int top_shift[7] = '{31, 32, 39, 41, 47, 48, 63};
    int abort_at[10] = '{3, 10, 19, 20, 36, 51, 52, 53, 100, 149};
    int reset_at[3] = '{19, 52, 120};
    logic [7:0] bit_kv[3] = '{255, 254, 255};
    logic [15:0] bit_max[3] = '{86, 22018, 43863};
    int bit_index[3] = '{32, 40, 41};

    // margin equal to the limit, and the limit one below the margin
    baseline();
    m.kcool = 32'h8000_0000;
    load_set();
    do_enable("margin enable", passed);
    check(passed, "margin enable refused");
    m.heat_limit = 32'(model_margin());
    margin_edge("limit equal to the margin");
    arm_commit("armed with the limit equal to the margin");
    @(negedge clk);
    lim_heat = 32'd1;
    idle(2);
    expect_heat_refusal("heat of one with the limit equal to the margin");
    set_heat(0, 0);
    m.heat_limit = 32'(model_margin()) - 32'd1;
    margin_edge("limit one below the margin");
    disable_block();

    // Operands that set one margin bit above bit 31 and leave the low word
    // far below the limit, so only that bit refuses.
    for (int j = 0; j < 3; j++) begin
      widest_set(0);
      m.kv[0] = bit_kv[j];
      m.kmax[0] = bit_max[j];
      load_set();
      do_enable($sformatf("enable, margin bit %0d", bit_index[j]), passed);
      check(passed, $sformatf("enable, margin bit %0d refused", bit_index[j]));
      check((model_margin() >> bit_index[j]) == 1 &&
            (model_margin() & 64'hFFFF_FFFF) < 64'h0100_0000 &&
            (model_margin() >> 32) == (64'd1 << (bit_index[j] - 32)), $sformatf(
            "operands miss margin bit %0d", bit_index[j]));
      m.heat_limit = 32'hF000_0000;
      margin_edge($sformatf("commit, margin bit %0d alone", bit_index[j]));
      disable_block();
    end

    // shifts that use the top levels of the shared shifter
    foreach (top_shift[j]) begin
      widest_set(top_shift[j]);
      load_set();
      do_enable($sformatf("enable, widest operands at shift %0d", top_shift[j]), passed);
      check(passed, $sformatf("enable at shift %0d refused", top_shift[j]));
      m.heat_limit = 32'hF000_0000;
      margin_edge($sformatf("commit, widest operands at shift %0d", top_shift[j]));
      disable_block();
    end

    // heat(min) and heat(fb) of the widest operands against cool
    widest_set(9);
    m.kmin[0] = 16'hFFF0;
    m.fallback = 16'hFFFF;
    m.pcap = 32'hFFFF_FFFF;
    m.budget = 32'hFFFF_FFFF;
    heat_top = (64'd255 * 64'hFFFF * 64'hFFFF) >> 9;
    heat_low = (64'd255 * 64'hFFF0 * 64'hFFFF) >> 9;

    // k_cool of 2^32 - 1 makes cool one below the limit
    cool_case("heat(fb) at cool", 32'(heat_top + 1), 1'b1, 16'h0000);
    cool_case("heat(fb) one above cool", 32'(heat_top), 1'b0, 16'h0040);
    cool_case("heat(min) at cool", 32'(heat_low + 1), 1'b0, 16'h0040);
    cool_case("heat(min) one above cool", 32'(heat_low), 1'b0, 16'h0044);

    // the same products in commit validations
    m.heat_limit = 32'(heat_top + 1);
    load_shadow();
    do_enable("enable for widest commits", passed);
    check(passed, "enable for widest commits refused");
    do_commit("commit, heat(fb) at cool, limit kept", passed);
    check(passed, "commit, heat(fb) at cool, limit kept: refused");
    wr(A_CMD, CMD_CANCEL);
    m.heat_limit = 32'(heat_top);
    commit_case(R_FB_HEAT, "commit, heat(fb) one above cool");
    disable_block();

    // Disable aborts a commit validation at every step of the schedule. The
    // enable after it has no margin, and the next commit forms its own with
    // another max.
    baseline();
    m.kcool = 32'h8000_0000;
    foreach (abort_at[j]) begin
      m.kmax[0] = (j % 2 == 0) ? 16'd12800 : 16'd6400;
      m.heat_limit = 10_000_000;
      set_heat(0, 0);
      load_set();
      do_enable($sformatf("enable before an abort in cycle %0d", abort_at[j]), passed);
      check(passed, $sformatf("enable before an abort in cycle %0d refused", abort_at[j]));
      m.heat_limit = 10_000_000 - 1;
      load_shadow();
      rd(A_VAL_RESULT, vr_before);
      wr(A_CMD, CMD_COMMIT);
      t_dec = last_decision;
      while (cyc < t_dec + abort_at[j] - 3) @(negedge clk);
      apb(1'b1, A_CMD, CMD_DISABLE, 4'hF, r, err, ws);
      check(!err && last_decision == t_dec + abort_at[j], $sformatf(
            "disable for cycle %0d decided at +%0d", abort_at[j], last_decision - t_dec));
      idle(2);
      rd(A_STATUS, r);
      check(!r[ST_VBUSY] && !r[ST_ENABLED] && !r[ST_ARMED], $sformatf(
            "abort in cycle %0d: status %08h", abort_at[j], r));
      rd(A_VAL_RESULT, r);
      check(r == vr_before, $sformatf("abort in cycle %0d changed VAL_RESULT", abort_at[j]));
      expect_no_event($sformatf("abort in cycle %0d", abort_at[j]));

      m.kmax[0] = (j % 2 == 0) ? 16'd6400 : 16'd12800;
      load_set();
      set_heat(m.heat_limit - 32'd1000, 0);
      check(model_margin() > 1000, "margin below the heat gap");
      do_enable($sformatf("enable after an abort in cycle %0d", abort_at[j]), passed);
      check(passed, $sformatf("enable after an abort in cycle %0d refused", abort_at[j]));
      m.heat_limit = 10_000_000 - 2;
      margin_edge($sformatf("commit after an abort in cycle %0d", abort_at[j]));
      disable_block();
    end

    // Reset in mid-validation. The first enable after it forms a smaller
    // margin, which a margin kept from before the reset would refuse.
    foreach (reset_at[j]) begin
      baseline();
      m.kcool = 32'h8000_0000;
      m.heat_limit = 10_000_000;
      set_heat(0, 0);
      load_set();
      do_enable($sformatf("enable before a reset in cycle %0d", reset_at[j]), passed);
      m.heat_limit = 10_000_000 - 1;
      load_shadow();
      wr(A_CMD, CMD_COMMIT);
      t_dec = last_decision;
      while (cyc < t_dec + reset_at[j] - 2) @(negedge clk);
      reset_dut();
      rd(A_STATUS, r);
      check(r[ST_FIRST] && !r[ST_VBUSY] && !r[ST_ENABLED] && !r[ST_ARMED], $sformatf(
            "reset in cycle %0d: status %08h", reset_at[j], r));
      rd(A_VAL_RESULT, r);
      check(r == 32'h0, $sformatf("reset in cycle %0d: VAL_RESULT %08h", reset_at[j], r));
      expect_no_event($sformatf("reset in cycle %0d", reset_at[j]));

      // the first enable takes HEAT_INIT, not the heat of limiter and checker
      m.kmax[0] = 6400;
      m.heat_limit = 10_000_000;
      load_set();
      set_heat(m.heat_limit + 32'd1, m.heat_limit + 32'd1);
      do_enable($sformatf("first enable after a reset in cycle %0d", reset_at[j]), passed);
      check(passed, $sformatf("first enable after a reset in cycle %0d refused", reset_at[j]));
      m.heat_limit = 10_000_000 - 1;
      margin_edge($sformatf("commit after a reset in cycle %0d", reset_at[j]));
      disable_block();
    end

    // shadow write, cancel and commit decided in the last busy cycle of a
    // commit validation are refused, and accepted in the cycle after
    baseline();
    m.kcool = 32'h8000_0000;
    m.heat_limit = 10_000_000;
    set_heat(0, 0);
    load_set();
    do_enable("enable for the last busy cycle", passed);
    check(passed, "enable for the last busy cycle refused");
    m.heat_limit = 10_000_000 - 1;
    load_shadow();

    for (int late = 0; late < 2; late++) begin
      set_heat(m.heat_limit, 0);
      wr(A_CMD, CMD_COMMIT);
      t_dec = last_decision;
      while (cyc < t_dec + VAL_LAT - 3 + late) @(negedge clk);
      apb(1'b1, A_HEAT_LIMIT, 32'd5, 4'hF, r, err, ws);
      check(last_decision == t_dec + VAL_LAT + late, "shadow write decided late");
      check(err == (late == 0), $sformatf("shadow write in cycle %0d: PSLVERR %0d",
                                          VAL_LAT + late, err));
      expect_event(EV_COMMIT_REF, 32'(HEAT_BELOW), $sformatf(
                   "refusal with a shadow write in cycle %0d", VAL_LAT + late));
      if (late == 0) begin
        expect_event(EV_APB_REF, own_apb_data(REF_SHADOW, 1, A_HEAT_LIMIT),
                     "shadow write in the last busy cycle");
      end
      rd(A_HEAT_LIMIT, r);
      check(r == ((late == 0) ? m.heat_limit : 32'd5), $sformatf(
            "HEAT_LIMIT %0d after a write in cycle %0d", r, VAL_LAT + late));
      wr(A_HEAT_LIMIT, m.heat_limit);
      expect_commit_ref(1'b1, $sformatf("shadow write in cycle %0d", VAL_LAT + late));
      expect_no_event($sformatf("shadow write in cycle %0d", VAL_LAT + late));
    end

    set_heat(0, 0);
    wr(A_CMD, CMD_COMMIT);
    t_dec = last_decision;
    while (cyc < t_dec + VAL_LAT - 3) @(negedge clk);
    apb(1'b1, A_CMD, CMD_CANCEL, 4'hF, r, err, ws);
    check(err && last_decision == t_dec + VAL_LAT, "cancel in the last busy cycle accepted");
    expect_event(EV_APB_REF, own_apb_data(REF_COMMAND, 1, A_CMD), "cancel in the last busy cycle");
    check(commit_armed, "commit not armed after a cancel in its last busy cycle");
    wr(A_CMD, CMD_CANCEL);

    wr(A_CMD, CMD_COMMIT);
    t_dec = last_decision;
    while (cyc < t_dec + VAL_LAT - 3) @(negedge clk);
    apb(1'b1, A_CMD, CMD_COMMIT, 4'hF, r, err, ws);
    check(err && last_decision == t_dec + VAL_LAT, "commit in the last busy cycle accepted");
    expect_event(EV_APB_REF, own_apb_data(REF_COMMAND, 1, A_CMD), "commit in the last busy cycle");
    check(commit_armed, "commit not armed after a commit in its last busy cycle");
    wr(A_CMD, CMD_CANCEL);
    expect_val_result(VR_COMMIT, "last busy cycle");
    expect_no_event("last busy cycle");
    disable_block();
  endtask

  // ==========================================================================
  // Test: event floods from ingest and link
  // ==========================================================================
  localparam int FLOOD_CYCLES = 300;
  localparam int FLOOD_BURSTS = 6;
  localparam int FLOOD_BURST_CYCLES = 16;
  localparam int FLOOD_GAP = 160;
  localparam int LIM_SPACING = 21;
  localparam int SRC_DEPTH = 4;
  localparam int FIFO_DEPTH = 32;
  localparam int APB_WAIT_MAX = 19;
  localparam int OWN_WAIT_MAX = 19;
  localparam int OWN_FLOOD_LIMIT = 2000;
  localparam int OWN_REFUSALS = 8;

  // Unit queues and round robin as section 11.8 gives them, fed with the
  // events on the source ports. Events that a full queue drops are counted
  // and left out of the expected order.
  bit  floodm_on;
  ev_t floodm_queue [4][$];
  ev_t floodm_expect[4][$];
  int  floodm_rr;
  int  floodm_drops  [4];
  int  floodm_fifo_peak;
  int  floodm_fifo_full;

  always @(posedge clk) begin
    if (floodm_on && rst_n) begin
      int sel;
      bit [3:0] moved;
      sel   = -1;
      moved = 4'h0;
      for (int k = 0; k < 4; k++) begin
        int idx;
        idx = (floodm_rr + k) % 4;
        if (sel < 0 && floodm_queue[idx].size() != 0) sel = idx;
      end
      if (sel >= 0) begin
        moved[sel] = 1'b1;
        floodm_rr  = (sel + 1) % 4;
      end
      if (floodm_queue[2].size() == SRC_DEPTH) moved[2] = 1'b1;
      for (int i = 0; i < 4; i++) begin
        if (moved[i]) void'(floodm_queue[i].pop_front());
        if (src_valid[i]) begin
          if (floodm_queue[i].size() == SRC_DEPTH) begin
            floodm_drops[i]++;
          end else begin
            floodm_queue[i].push_back('{src_code[i], src_seq[i], src_data[i]});
            floodm_expect[i].push_back('{src_code[i], src_seq[i], src_data[i]});
          end
        end
      end
      if (int'(dut.u_evt.mbt_reg_fifo_count) > floodm_fifo_peak) begin
        floodm_fifo_peak = int'(dut.u_evt.mbt_reg_fifo_count);
      end
      if (int'(dut.u_evt.mbt_reg_fifo_count) == FIFO_DEPTH) floodm_fifo_full++;
    end
  end

  function automatic void floodm_start();
    for (int i = 0; i < 4; i++) begin
      floodm_queue[i].delete();
      floodm_expect[i].delete();
      floodm_drops[i] = 0;
    end
    floodm_rr        = 0;
    floodm_fifo_peak = 0;
    floodm_fifo_full = 0;
    floodm_on        = 1'b1;
  endfunction

  function automatic int floodm_dropped();
    return floodm_drops[0] + floodm_drops[1] + floodm_drops[2] + floodm_drops[3];
  endfunction

  // One cycle of source events, driven at the falling edge
  task automatic flood_cycle(input logic [3:0] which, input int k);
    @(negedge clk);
    for (int i = 0; i < 4; i++) begin
      src_valid[i] = which[i];
      if (which[i]) begin
        src_code[i] = 8'h10 * 8'(i + 1) + 8'(k % 15);
        src_seq[i]  = 16'(pushed);
        src_data[i] = $urandom() | 32'h1;
        pushed++;
      end
    end
  endtask

  // Pop one event with EVT_DATA alone and match it by its data, which is
  // never zero, so zero marks an empty FIFO. With a full FIFO the events of
  // one source may have gaps, never a change of order.
  task automatic flood_pop(input int src, output bit got);
    logic [31:0] d;
    bit err;
    int ws;
    apb(1'b0, A_EVT_DATA, 32'h0, 4'h0, d, err, ws);
    check(!err, "EVT_DATA read refused");
    got = 1'b0;
    if (d == 32'h0) return;
    while (floodm_expect[src].size() != 0 && floodm_expect[src][0].data != d) begin
      void'(floodm_expect[src].pop_front());
    end
    check(floodm_expect[src].size() != 0, $sformatf("source %0d: event %08h out of order", src, d));
    if (floodm_expect[src].size() != 0) void'(floodm_expect[src].pop_front());
    got = 1'b1;
  endtask

  // One source raises an event in every cycle for FLOOD_CYCLES cycles while
  // software pops as fast as APB allows. Two refused accesses are made near
  // the end of the flood.
  task automatic flood_alone(input int src, input string what);
    logic [31:0] r, drops;
    bit err, got, flooding;
    int n_pop, n_own, flood_end, refused_done, first_ws, second_ws;

    reset_dut();
    floodm_start();
    pushed   = 0;
    n_pop    = 0;
    n_own    = 0;
    flooding = 1'b1;
    fork
      begin
        for (int k = 0; k < FLOOD_CYCLES; k++) flood_cycle(4'b0001 << src, k);
        @(negedge clk);
        src_valid = 4'h0;
        flood_end = cyc;
        flooding  = 1'b0;
      end
      begin
        while (flooding && pushed < FLOOD_CYCLES - 45) begin
          flood_pop(src, got);
          if (got) n_pop++;
        end
        apb(1'b1, A_FEATURE, 0, 4'hF, r, err, first_ws);
        if (err) n_own++;
        apb(1'b1, A_FEATURE, 0, 4'hF, r, err, second_ws);
        if (err) n_own++;
        refused_done = cyc;
      end
    join
    idle(20);

    check(n_own == 2, {what, ": both accesses refused"});
    check(first_ws == 1, $sformatf("%s: first refusal took %0d wait states", what, first_ws));
    check(second_ws <= APB_WAIT_MAX, $sformatf("%s: second refusal took %0d wait states", what,
                                               second_ws));
    check(refused_done < flood_end, $sformatf(
          "%s: second refusal completed in cycle %0d, flood ended in %0d", what, refused_done,
          flood_end));
    check(floodm_dropped() == 0, $sformatf("%s: %0d events dropped by the unit queue", what,
                                           floodm_dropped()));
    check(floodm_fifo_full > 0, {what, ": FIFO never full"});

    flood_drain(src, n_pop);
    rd(A_EVT_DROPS, drops);
    rd(A_INT_STATUS, r);
    check(r[INT_EVT_OVERFLOW], {what, ": overflow flag"});
    check(n_pop + int'(drops) == pushed + n_own, $sformatf(
          "%s: %0d raised, %0d own, %0d popped, %0d counted as dropped", what, pushed, n_own,
          n_pop, drops));
    $display("%s: %0d events in %0d cycles, %0d popped, EVT_DROPS %0d, second refusal %0d wait states, FIFO full in %0d cycles",
             what, pushed, FLOOD_CYCLES, n_pop, drops, second_ws, floodm_fifo_full);
    floodm_on = 1'b0;
  endtask

  // Empty the FIFO, refusal events matched by code, the source's by data
  task automatic flood_drain(input int src, inout int n_pop);
    logic [31:0] head;
    bit err, got;
    int ws;
    forever begin
      apb(1'b0, A_EVT_HEAD, 32'h0, 4'h0, head, err, ws);
      if (!head[31]) break;
      if (head[7:0] == EV_APB_REF) begin
        logic [31:0] d;
        apb(1'b0, A_EVT_DATA, 32'h0, 4'h0, d, err, ws);
        check(d == own_apb_data(REF_READ_ONLY, 1, A_FEATURE), "refusal event data");
        n_pop++;
      end else begin
        flood_pop(src, got);
        if (got) n_pop++;
      end
    end
  endtask

  // Own slots watched from inside: the longest wait of each, events moved
  // and events dropped by a full slot or queue
  bit ownm_on;
  int ownm_wait     [4];
  int ownm_wait_max [4];
  int ownm_moved    [4];
  int ownm_slot_drops;

  always @(negedge clk) begin
    if (ownm_on && rst_n) begin
      bit [3:0] valid, take;
      valid = {
        dut.u_evt.mbt_reg_apb_slot_valid,
        dut.u_evt.mbt_reg_val_slot_valid,
        dut.u_evt.mbt_reg_rot_slot_valid,
        dut.u_evt.mbt_reg_done_slot_valid
      };
      take = {
        dut.u_evt.mbt_reg_apb_slot_take,
        dut.u_evt.mbt_reg_val_slot_take,
        dut.u_evt.mbt_reg_rot_slot_take,
        dut.u_evt.mbt_reg_done_slot_take
      };
      for (int i = 0; i < 4; i++) begin
        if (take[i]) ownm_moved[i]++;
        if (valid[i] && !take[i]) begin
          ownm_wait[i]++;
          if (ownm_wait[i] > ownm_wait_max[i]) ownm_wait_max[i] = ownm_wait[i];
        end else begin
          ownm_wait[i] = 0;
        end
      end
      ownm_slot_drops += int'(dut.u_evt.mbt_reg_done_slot_drop) +
          int'(dut.u_evt.mbt_reg_rot_slot_drop);
    end
  end

  // Decision cycle of the last transfer, which may have waited for its
  // refusal slot
  function automatic int unsigned decided_at(input int ws);
    return last_decision + int'(ws) - 1;
  endfunction

  // A refused commit validation during the flood, with the cycles from its
  // decision to the first STATUS read that finds it finished
  task automatic own_refused_commit(output int took);
    logic [31:0] r;
    bit err;
    int ws;
    int unsigned t_dec;
    apb(1'b1, A_CMD, CMD_COMMIT, 4'hF, r, err, ws);
    check(!err, "flood: commit command refused");
    t_dec = decided_at(ws);
    r = 32'h10;
    while (r[ST_VBUSY] && cyc < t_dec + 4 * VAL_LAT) apb(1'b0, A_STATUS, 0, 4'h0, r, err, ws);
    took = int'(decided_at(ws) - t_dec);
    rd(A_VAL_RESULT, r);
    check(r[15:0] != 16'h0, "flood: commit validation passed");
  endtask

  // Ingest and link raise an event in every cycle while software makes
  // refused accesses back to back, a commit completes, records close
  // rotations and two commit validations are refused. No event may wait in
  // its slot longer than the own place allows, and every event is popped
  // or counted as dropped.
  task automatic flood_own();
    logic [31:0] r, drops;
    bit err, passed, v, flooding, working;
    int ws, ws_max, n_own, n_pop, closes, took[2];
    logic [7:0] c;
    logic [15:0] sq;
    logic [31:0] d;

    reset_dut();
    baseline();
    load_set();
    do_enable("flood enable", passed);
    check(passed, "flood: enable passed");
    do_commit("flood commit", passed);
    check(passed, "flood: commit passed");
    attach_now();
    drain_events();
    wr(A_INT_STATUS, 32'h7F);

    for (int i = 0; i < 4; i++) begin
      ownm_wait[i]     = 0;
      ownm_wait_max[i] = 0;
      ownm_moved[i]    = 0;
    end
    ownm_slot_drops = 0;
    ownm_on = 1'b1;
    closes = s_closes;
    pushed = 0;
    n_own = 0;
    ws_max = 0;
    flooding = 1'b1;
    working = 1'b1;
    fork
      begin
        for (int k = 0; k < OWN_FLOOD_LIMIT && working; k++) flood_cycle(4'b1001, k);
        @(negedge clk);
        src_valid = 4'h0;
        flooding  = 1'b0;
      end
      begin
        repeat (8) @(negedge clk);
        complete_now();
        n_own++;
        for (int j = 0; j < 3; j++) begin
          send_rotation(3, 1'b0);
          send_record(1'b1, 16'($urandom()), 4);
        end
      end
      begin
        repeat (4) @(negedge clk);
        for (int j = 0; j < OWN_REFUSALS; j++) begin
          apb(1'b1, A_FEATURE, 0, 4'hF, r, err, ws);
          check(err, "flood: FEATURE write accepted");
          n_own++;
          if (ws > ws_max) ws_max = ws;
        end
        wr(A_POWER_CAP, 32'h0);
        for (int j = 0; j < 2; j++) begin
          own_refused_commit(took[j]);
          n_own++;
          apb(1'b1, A_FEATURE, 0, 4'hF, r, err, ws);
          n_own++;
          if (ws > ws_max) ws_max = ws;
        end
        working = 1'b0;
      end
    join
    idle(40);
    ownm_on = 1'b0;
    closes = s_closes - closes;
    n_own += closes;

    check(!flooding, "flood: ended");
    check(ws_max <= APB_WAIT_MAX, $sformatf("flood: a refused access took %0d wait states",
                                            ws_max));
    for (int j = 0; j < 2; j++) begin
      check(took[j] <= VAL_LAT + 3, $sformatf(
            "flood: refused commit validation %0d finished %0d cycles after its decision", j,
            took[j]));
    end
    for (int i = 0; i < 4; i++) begin
      check(ownm_wait_max[i] <= OWN_WAIT_MAX, $sformatf(
            "flood: own slot %0d held an event for %0d cycles", i, ownm_wait_max[i]));
    end
    check(closes == 3, $sformatf("flood: %0d rotations closed", closes));
    check(ownm_moved[0] == 1 && ownm_moved[1] == closes && ownm_moved[2] == 2 &&
          ownm_moved[3] == OWN_REFUSALS + 2, $sformatf(
          "flood: own events moved %0d done, %0d close, %0d validation, %0d APB", ownm_moved[0],
          ownm_moved[1], ownm_moved[2], ownm_moved[3]));
    check(ownm_slot_drops == 0, $sformatf("flood: %0d commit done or close events dropped",
                                          ownm_slot_drops));

    n_pop = 0;
    v = 1'b1;
    while (v) begin
      pop(v, c, sq, d);
      if (v) n_pop++;
    end
    rd(A_EVT_DROPS, drops);
    rd(A_INT_STATUS, r);
    check(r[INT_EVT_OVERFLOW], "flood: overflow flag");
    check(n_pop + int'(drops) == pushed + n_own, $sformatf(
          "flood: %0d raised, %0d own, %0d popped, %0d counted as dropped", pushed, n_own, n_pop,
          drops));
    $display("own events in a flood: %0d cycles, refused access at most %0d wait states, validations %0d and %0d cycles, longest own waits %0d %0d %0d %0d",
             pushed / 2, ws_max, took[0], took[1], ownm_wait_max[0], ownm_wait_max[1],
             ownm_wait_max[2], ownm_wait_max[3]);
  endtask

  task automatic test_event_flood();
    logic [31:0] r, drops;
    bit busy, v;
    int n_pop, model_drops;
    logic [ 7:0] c;
    logic [15:0] s;
    logic [31:0] d;

    // runts of one beat, then acks for no frame, each alone
    flood_alone(0, "ingest flood");
    flood_alone(3, "link flood");

    // Ingest and link together in short bursts, the limiter at one event
    // per record and the checker now and then. The FIFO keeps room, so every
    // drop is a unit queue's.
    reset_dut();
    floodm_start();
    pushed = 0;
    n_pop  = 0;
    busy   = 1'b1;
    fork
      begin
        int k;
        k = 0;
        for (int b = 0; b < FLOOD_BURSTS; b++) begin
          for (int j = 0; j < FLOOD_BURST_CYCLES + FLOOD_GAP; j++) begin
            logic [3:0] which;
            which = 4'h0;
            if (j < FLOOD_BURST_CYCLES) which = 4'b1001;
            if (k % LIM_SPACING == 0) which[1] = 1'b1;
            if (j == 2 || j == 3 || j == 9) which[2] = 1'b1;
            flood_cycle(which, k);
            k++;
          end
        end
        @(negedge clk);
        src_valid = 4'h0;
        busy = 1'b0;
      end
      begin
        v = 1'b1;
        while (busy || v) begin
          pop(v, c, s, d);
          if (v) begin
            int src;
            n_pop++;
            src = int'(c[7:4]) - 1;
            if (src < 0 || src > 3 || floodm_expect[src].size() == 0) begin
              check(0, $sformatf("burst: unexpected event %02h", c));
            end else begin
              check(c == floodm_expect[src][0].code && s == floodm_expect[src][0].seq &&
                    d == floodm_expect[src][0].data, $sformatf(
                    "burst: source %0d event %02h/%04h is not the next kept one", src, c, s));
              void'(floodm_expect[src].pop_front());
            end
          end
        end
      end
    join
    for (int i = 0; i < 4; i++) begin
      check(floodm_expect[i].size() == 0, $sformatf("burst: %0d kept events of source %0d lost",
                                                   floodm_expect[i].size(), i));
    end
    model_drops = floodm_dropped();
    rd(A_EVT_DROPS, drops);
    rd(A_INT_STATUS, r);
    check(model_drops > 0, "burst: no unit queue overflowed");
    check(floodm_drops[1] == 0 && floodm_drops[2] == 0, "burst: limiter or checker event dropped");
    check(floodm_fifo_full == 0, "burst: FIFO full");
    check(int'(drops) == model_drops, $sformatf("burst: EVT_DROPS %0d, model %0d", drops,
                                                model_drops));
    check(r[INT_EVT_OVERFLOW], "burst: overflow flag");
    $display("bursts: %0d events, ingest %0d and link %0d dropped, EVT_DROPS %0d, FIFO peak %0d",
             pushed, floodm_drops[0], floodm_drops[3], drops, floodm_fifo_peak);
    floodm_on = 1'b0;

    flood_own();
  endtask

  // ==========================================================================
  // Test: ECG registers, lock and enable check
  // ==========================================================================
  typedef struct {
    logic [16:0] tol;
    logic [31:0] refract;
    logic [31:0] loss;
    string       what;
  } ecg_limits_t;

  // the ECG enable is off when this is called
  task automatic ecg_limits(input logic [16:0] tol, input logic [31:0] refract,
                            input logic [31:0] loss);
    wr(A_ECG_TOL, 32'(tol));
    wr(A_ECG_REFRACT, refract);
    wr(A_ECG_LOSS, loss);
    m.ecg_tol     = tol;
    m.ecg_refract = refract;
    m.ecg_loss    = loss;
  endtask

  task automatic ecg_switch_on(input logic [1:0] mcode, input string what);
    logic [31:0] r;
    wr(A_ECG_CTRL, {26'd0, mcode, 4'h1});
    m.ecg_en    = 1'b1;
    m.ecg_mcode = mcode;
    check(cfg_ecg_enable && cfg_ecg_mcode == mcode, {what, ": ECG enable on"});
    rd(A_ECG_CTRL, r);
    check(r == {26'd0, mcode, 4'h1}, $sformatf("%s: ECG_CTRL reads %08h", what, r));
  endtask

  task automatic ecg_switch_off(input logic [1:0] mcode);
    wr(A_ECG_CTRL, {26'd0, mcode, 4'h0});
    m.ecg_en    = 1'b0;
    m.ecg_mcode = mcode;
    check(!cfg_ecg_enable && cfg_ecg_mcode == mcode, "ECG enable off");
  endtask

  task automatic ecg_shadow();
    wr(A_ECG_GATE, 32'(m.ecg_gate));
    wr(A_ECG_WINDOW, {m.ecg_stop, m.ecg_start});
    wr(A_ECG_RAMP, 32'(m.ecg_ramp));
    wr(A_ECG_FLOOR, 32'(m.ecg_floor));
  endtask

  // every register of the feature, with its writable bits
  rw_t ecg_rw_list[$];
  logic [15:0] ecg_ro_list[] = '{
      A_ECG_STATUS, A_ECG_LAST_RR, A_ECG_MEAN, A_ECG_R_COUNT, A_DRV_ECG_SLOPE
  };

  function automatic void build_ecg_list();
    ecg_rw_list = {};
    ecg_rw_list.push_back('{A_ECG_TOL, 32'h1_FFFF, ECG != 0, 1});
    ecg_rw_list.push_back('{A_ECG_REFRACT, 32'hFFFF_FFFF, ECG != 0, 1});
    ecg_rw_list.push_back('{A_ECG_LOSS, 32'hFFFF_FFFF, ECG != 0, 1});
    ecg_rw_list.push_back('{A_ECG_GATE, 32'h1, ECG != 0, 0});
    ecg_rw_list.push_back('{A_ECG_WINDOW, 32'hFFFF_FFFF, ECG != 0, 0});
    ecg_rw_list.push_back('{A_ECG_RAMP, 32'hFFFF, ECG != 0, 0});
    ecg_rw_list.push_back('{A_ECG_FLOOR, 32'hFFFF, ECG != 0, 0});
  endfunction

  task automatic ecg_drive_status();
    ecg_state      = 2'($urandom_range(2));
    ecg_set_valid  = 1'($urandom());
    ecg_hist_count = 4'($urandom_range(8));
    ecg_last_rr    = $urandom();
    ecg_mean       = $urandom();
    ecg_r_count    = $urandom();
  endtask

  task automatic ecg_check_status(input string what);
    logic [31:0] r, exp;
    exp = (ECG != 0) ? {24'd0, ecg_hist_count, ecg_set_valid, cfg_ecg_enable, ecg_state} : 32'h0;
    rd(A_ECG_STATUS, r);
    check(r == exp, $sformatf("%s: ECG_STATUS %08h, expected %08h", what, r, exp));
    rd(A_ECG_LAST_RR, r);
    check(r == ((ECG != 0) ? ecg_last_rr : 32'h0), {what, ": ECG_LAST_RR"});
    rd(A_ECG_MEAN, r);
    check(r == ((ECG != 0) ? ecg_mean : 32'h0), {what, ": ECG_MEAN"});
    rd(A_ECG_R_COUNT, r);
    check(r == ((ECG != 0) ? ecg_r_count : 32'h0), {what, ": ECG_R_COUNT"});
  endtask

  // Without ECG_ON every register reads zero and every write, locked or
  // not, is ignored without PSLVERR.
  task automatic ecg_apb_min();
    logic [31:0] r;
    bit err, passed;
    int ws;
    logic [15:0] every[$];
    foreach (ecg_rw_list[i]) every.push_back(ecg_rw_list[i].a);
    foreach (ecg_ro_list[i]) every.push_back(ecg_ro_list[i]);
    every.push_back(A_ECG_CTRL);
    ecg_drive_status();
    ecg_check_status("left out");
    ecg_limits(17'h2666, 32'd1000, 32'd100000);
    foreach (every[i]) begin
      apb(1'b1, every[i], 32'hFFFF_FFFF, 4'hF, r, err, ws);
      check(!err, $sformatf("left out 0x%04h: write refused", every[i]));
      apb(1'b1, every[i], 32'h0000_0031, 4'h3, r, err, ws);
      check(!err, $sformatf("left out 0x%04h: partial strobe refused", every[i]));
      rd(every[i], r);
      check(r == 32'h0, $sformatf("left out 0x%04h reads %08h", every[i], r));
    end
    check(cfg_ecg_enable == 0 && cfg_ecg_mcode == 0 && cfg_ecg_tol == 0 &&
          cfg_ecg_refract == 0 && cfg_ecg_loss == 0, "left out: static outputs zero");
    check(shd_ecg_gate == 0 && shd_ecg_start == 0 && shd_ecg_end == 0 && shd_ecg_ramp == 0 &&
          shd_ecg_floor == 0 && drv_ecg_slope == 0, "left out: shadow outputs zero");
    expect_refused(1'b1, A_STAT_ECG_BEATS, 1, 4'hF, REF_READ_ONLY, "left out: STAT_ECG_BEATS write");
    expect_refused(1'b1, A_STAT_ECG_GATE, 1, 4'hF, REF_READ_ONLY, "left out: STAT_ECG_GATE write");
    rd(A_STAT_ECG_BEATS, r);
    check(r == 0, "left out: STAT_ECG_BEATS");

    // an ECG_CTRL write while the block is enabled is ignored too
    baseline();
    load_set();
    do_enable("left out, enable", passed);
    check(passed, "left out: enable passed");
    apb(1'b1, A_ECG_CTRL, 32'h1, 4'hF, r, err, ws);
    check(!err && !cfg_ecg_enable, "left out: ECG_CTRL while enabled");
    apb(1'b1, A_ECG_WINDOW, 32'h1234_1234, 4'hF, r, err, ws);
    check(!err, "left out: ECG_WINDOW while enabled");
    disable_block();
  endtask

  task automatic test_ecg_apb();
    logic [31:0] r, v, exp;
    bit err, passed, ok;
    int ws, n_on, n_off;
    ecg_limits_t bad[$];
    ecg_limits_t good[$];

    build_ecg_list();
    baseline();

    // reset values
    foreach (ecg_rw_list[i]) begin
      rd(ecg_rw_list[i].a, r);
      check(r == 32'h0, $sformatf("reset value of 0x%04h is %08h", ecg_rw_list[i].a, r));
    end
    rd(A_ECG_CTRL, r);
    check(r == 32'h0, "reset value of ECG_CTRL");
    foreach (ecg_ro_list[i]) begin
      rd(ecg_ro_list[i], r);
      check(r == 32'h0, $sformatf("reset value of 0x%04h is %08h", ecg_ro_list[i], r));
    end
    if (ECG == 0) begin
      ecg_apb_min();
      return;
    end

    // status registers show the unit's outputs
    for (int k = 0; k < 16; k++) begin
      ecg_drive_status();
      ecg_check_status($sformatf("status %0d", k));
    end
    foreach (ecg_ro_list[i]) begin
      expect_refused(1'b1, ecg_ro_list[i], 32'hFFFF_FFFF, 4'hF, REF_READ_ONLY, $sformatf(
                     "read-only 0x%04h", ecg_ro_list[i]));
    end
    expect_refused(1'b1, A_STAT_ECG_BEATS, 1, 4'hF, REF_READ_ONLY, "STAT_ECG_BEATS write");
    expect_refused(1'b1, A_STAT_ECG_GATE, 1, 4'hF, REF_READ_ONLY, "STAT_ECG_GATE write");

    // write and read back with the ECG enable off
    foreach (ecg_rw_list[i]) begin
      v = $urandom();
      wr(ecg_rw_list[i].a, v);
      rd(ecg_rw_list[i].a, r);
      exp = v & ecg_rw_list[i].mask;
      check(r == exp, $sformatf("readback 0x%04h: %08h, expected %08h", ecg_rw_list[i].a, r, exp));
    end
    wr(A_ECG_WINDOW, 32'hA5A5_5A5A);
    check(shd_ecg_start == 16'h5A5A && shd_ecg_end == 16'hA5A5, "window outputs");
    wr(A_ECG_FLOOR, 32'h0001_4000);
    wr(A_ECG_RAMP, 32'h0002_0800);
    wr(A_ECG_GATE, 32'hFFFF_FFFF);
    check(shd_ecg_floor == 16'h4000 && shd_ecg_ramp == 16'h0800 && shd_ecg_gate, "shadow outputs");
    wr(A_ECG_GATE, 32'h0);
    m.ecg_gate  = 1'b0;
    m.ecg_start = 16'h5A5A;
    m.ecg_stop  = 16'hA5A5;
    m.ecg_ramp  = 16'h0800;
    m.ecg_floor = 16'h4000;
    wr(A_ECG_TOL, 32'hFFFF_FFFF);
    check(cfg_ecg_tol == 17'h1_FFFF, "tol output");
    ecg_switch_off(2'd3);
    rd(A_ECG_CTRL, r);
    check(r == 32'h30, $sformatf("ECG_CTRL with the enable off reads %08h", r));
    wr(A_ECG_CTRL, 32'hFFFF_FFCE);
    rd(A_ECG_CTRL, r);
    check(r == 32'h0 && !cfg_ecg_enable, "ECG_CTRL keeps bits 5:4 and 0 only");

    // every kind of invalid static value refuses the ECG enable
    bad.push_back('{17'h0_0000, 32'd1000, 32'd100000, "tol 0"});
    bad.push_back('{17'h1_0000, 32'd1000, 32'd100000, "tol 1.0"});
    bad.push_back('{17'h1_0001, 32'd1000, 32'd100000, "tol above 1.0"});
    bad.push_back('{17'h1_FFFF, 32'd1000, 32'd100000, "tol largest"});
    bad.push_back('{17'h0_2666, 32'd0, 32'd100000, "refractory time 0"});
    bad.push_back('{17'h0_2666, 32'd63, 32'd100000, "refractory time 63"});
    bad.push_back('{17'h0_2666, 32'd100000, 32'd100000, "refractory time equal to loss"});
    bad.push_back('{17'h0_2666, 32'd100001, 32'd100000, "refractory time above loss"});
    bad.push_back('{17'h0_2666, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "both largest"});
    bad.push_back('{17'h0_2666, 32'd64, 32'd0, "loss 0"});
    bad.push_back('{17'h0_0000, 32'd0, 32'd0, "reset values"});
    foreach (bad[i]) begin
      ecg_limits(bad[i].tol, bad[i].refract, bad[i].loss);
      check(!ecg_statics_valid(bad[i].tol, bad[i].refract, bad[i].loss), {bad[i].what,
                                                                          ": case is valid"});
      expect_refused(1'b1, A_ECG_CTRL, 32'h21, 4'hF, REF_ECG_INVALID, {"ECG enable, ", bad[i].what});
      check(!cfg_ecg_enable && cfg_ecg_mcode == 2'd0, {bad[i].what, ": ECG_CTRL changed"});
    end

    // valid values are taken, and nothing they depend on can change
    good.push_back('{17'h0_2666, 32'd20000, 32'd1000000, "typical"});
    good.push_back('{17'h0_0001, 32'd64, 32'd65, "smallest"});
    good.push_back('{17'h0_FFFF, 32'hFFFF_FFFE, 32'hFFFF_FFFF, "largest"});
    foreach (good[i]) begin
      ecg_limits(good[i].tol, good[i].refract, good[i].loss);
      check(ecg_statics_valid(good[i].tol, good[i].refract, good[i].loss), {good[i].what,
                                                                            ": case is invalid"});
      ecg_switch_on(2'(i + 1), {"ECG enable, ", good[i].what});
      check(cfg_ecg_tol == good[i].tol && cfg_ecg_refract == good[i].refract &&
            cfg_ecg_loss == good[i].loss, {good[i].what, ": static outputs"});
      ecg_check_status({good[i].what, ": status with the ECG enable"});
      expect_refused(1'b1, A_ECG_TOL, 32'h2000, 4'hF, REF_ECG_LOCKED, "tol while on");
      expect_refused(1'b1, A_ECG_REFRACT, 32'd500, 4'hF, REF_ECG_LOCKED, "refractory time while on");
      expect_refused(1'b1, A_ECG_LOSS, 32'd5000000, 4'hF, REF_ECG_LOCKED, "loss while on");
      expect_refused(1'b1, A_ECG_CTRL, {26'd0, 2'(i + 1), 4'h1}, 4'hF, REF_ECG_LOCKED,
                     "ECG enable again while on");
      expect_refused(1'b1, A_ECG_CTRL, 32'h1, 4'hF, REF_ECG_LOCKED, "new MCODE while on");
      check(cfg_ecg_enable && cfg_ecg_mcode == 2'(i + 1) && cfg_ecg_tol == good[i].tol &&
            cfg_ecg_refract == good[i].refract && cfg_ecg_loss == good[i].loss, {
            good[i].what, ": locked values changed"});
      expect_refused(1'b1, A_ECG_TOL, 32'h2000, 4'h7, REF_STROBE, "strobe before the ECG lock");
      ecg_switch_off(2'(i));
    end

    // random values against the rule
    n_on  = 0;
    n_off = 0;
    for (int k = 0; k < 200; k++) begin
      logic [16:0] tol;
      logic [31:0] refract, loss;
      case ($urandom_range(3))
        0: tol = 17'($urandom());
        1: tol = 17'h1_0000 + 17'($urandom_range(2)) - 17'd1;
        2: tol = 17'($urandom_range(1));
        default: tol = 17'($urandom_range(17'hFFFF));
      endcase
      refract = ($urandom_range(1) == 0) ? 32'($urandom_range(128)) : $urandom();
      case ($urandom_range(2))
        0: loss = refract + 32'($urandom_range(2)) - 32'd1;
        1: loss = $urandom();
        default: loss = refract + 32'($urandom_range(1 << 20));
      endcase
      ecg_limits(tol, refract, loss);
      ok = ecg_statics_valid(tol, refract, loss);
      if (ok) begin
        ecg_switch_on(2'($urandom()), $sformatf("random %0d", k));
        ecg_switch_off(2'd0);
        n_on++;
      end else begin
        expect_refused(1'b1, A_ECG_CTRL, 32'h1, 4'hF, REF_ECG_INVALID, $sformatf(
                       "random %0d: tol %05h, refractory %08h, loss %08h", k, tol, refract, loss));
        n_off++;
      end
    end
    check(n_on > 40 && n_off > 40, $sformatf("random cases: %0d valid, %0d invalid", n_on, n_off));

    // strobe and static lock come before the ECG rules
    ecg_limits(17'h0, 32'd0, 32'd0);
    expect_refused(1'b1, A_ECG_CTRL, 32'h1, 4'h1, REF_STROBE, "strobe before the ECG check");
    ing_busy = 1'b1;
    expect_refused(1'b1, A_ECG_CTRL, 32'h1, 4'hF, REF_STATIC, "not drained before the ECG check");
    expect_refused(1'b1, A_ECG_TOL, 32'h1, 4'hF, REF_STATIC, "tol while not drained");
    ing_busy = 1'b0;
    load_set();
    do_enable("ECG off, enable", passed);
    check(passed, "enable with the ECG enable off and invalid ECG values");
    expect_refused(1'b1, A_ECG_CTRL, 32'h1, 4'hF, REF_STATIC, "ECG enable while enabled");
    expect_refused(1'b1, A_ECG_CTRL, 32'h0, 4'hF, REF_STATIC, "ECG_CTRL clear while enabled");
    expect_refused(1'b1, A_ECG_LOSS, 32'd9, 4'hF, REF_STATIC, "loss while enabled");
    disable_block();
    ecg_limits(17'h0_2666, 32'd20000, 32'd1000000);
    ecg_switch_on(2'd2, "ECG enable before the scan");
    do_enable("ECG on, enable", passed);
    check(passed, "enable with the ECG enable on");
    expect_refused(1'b1, A_ECG_TOL, 32'h1, 4'hF, REF_STATIC, "tol while enabled, ECG on");
    expect_refused(1'b1, A_ECG_CTRL, 32'h1, 4'hF, REF_STATIC, "ECG enable while enabled, ECG on");
    expect_refused(1'b1, A_ECG_CTRL, 32'h0, 4'hF, REF_STATIC, "ECG off while enabled");
    check(cfg_ecg_enable, "ECG enable kept while enabled");

    // shadow registers follow the shadow rules
    wr(A_ECG_FLOOR, 32'h2000);
    m.ecg_floor = 16'h2000;
    do_commit("ECG commit", passed);
    check(passed, "commit with the ECG shadow registers");
    expect_refused(1'b1, A_ECG_WINDOW, 32'h1, 4'hF, REF_SHADOW, "window while armed");
    expect_refused(1'b1, A_ECG_GATE, 32'h1, 4'hF, REF_SHADOW, "gate while armed");
    rd(A_DRV_ECG_SLOPE, r);
    check(r == drv_ecg_slope && r == model_slope(), "DRV_ECG_SLOPE reads the derived slope");
    wr(A_CMD, CMD_CANCEL);
    wr(A_ECG_RAMP, 32'h0100);
    disable_block();
    ecg_switch_off(2'd0);
    check(!cfg_ecg_enable, "ECG enable off after the scan");
    drain_events();
  endtask

  // ==========================================================================
  // Test: ECG window validation and ramp slope
  // ==========================================================================
  typedef struct {
    bit          gate;
    logic [15:0] start;
    logic [15:0] stop;
    logic [15:0] ramp;
    logic [15:0] floor;
    logic [15:0] reasons;
    string       what;
  } window_t;

  function automatic void ecg_set_window(input window_t w);
    m.ecg_gate  = w.gate;
    m.ecg_start = w.start;
    m.ecg_stop  = w.stop;
    m.ecg_ramp  = w.ramp;
    m.ecg_floor = w.floor;
  endfunction

  // one window at enable and at commit, against the expected reasons
  task automatic window_case(input window_t w, input bit ecg_on);
    logic [15:0] exp, want;
    bit passed;
    ecg_set_window(w);
    ecg_shadow();
    want = (ECG != 0 && ecg_on) ? w.reasons : 16'h0;
    exp  = model_reasons(1'b0, 1'b0, heat_now());
    check(exp == want, $sformatf("%s: model gives %04h, case expects %04h", w.what, exp, want));
    do_enable({w.what, ", enable"}, passed);
    check(passed == (want == 16'h0), {w.what, ": enable outcome"});
    if (passed) disable_block();

    // commit from a scan enabled on a good window
    m.ecg_gate  = 1'b1;
    m.ecg_start = 16'h6000;
    m.ecg_stop  = 16'hA000;
    m.ecg_ramp  = 16'h0800;
    m.ecg_floor = 16'h2000;
    ecg_shadow();
    do_enable({w.what, ", enable before the commit"}, passed);
    check(passed, {w.what, ": enable before the commit"});
    ecg_set_window(w);
    ecg_shadow();
    do_commit({w.what, ", commit"}, passed);
    check(passed == (want == 16'h0), {w.what, ": commit outcome"});
    if (passed) wr(A_CMD, CMD_CANCEL);
    disable_block();
  endtask

  task automatic test_ecg_valid();
    logic [31:0] r;
    bit passed;
    window_t cases[$];
    int n_pass;

    baseline();
    m.ecg_tol     = 17'h0_2666;
    m.ecg_refract = 32'd20000;
    m.ecg_loss    = 32'd1000000;
    load_set();
    wr(A_INT_ENABLE, 32'h3F);
    ecg_limits(m.ecg_tol, m.ecg_refract, m.ecg_loss);
    if (ECG != 0) ecg_switch_on(2'd3, "ECG enable for the window checks");

    // Window from 0x1000 to 0x9000 leaves 0x8000 outside, so two ramps of
    // 0x4000 fit and 0x4001 do not. From 0xF000 to 0x1000 it wraps and
    // leaves 0xE000 outside.
    cases.push_back('{1, 16'h1000, 16'h9000, 16'h0000, 16'h8001, 16'h2000, "floor above 1.0"});
    cases.push_back('{1, 16'h1000, 16'h9000, 16'h0000, 16'hFFFF, 16'h2000, "floor largest"});
    cases.push_back('{1, 16'h1000, 16'h9000, 16'h0000, 16'h8000, 16'h0000, "floor 1.0"});
    cases.push_back('{1, 16'h5000, 16'h5000, 16'h0000, 16'h4000, 16'h4000, "start equal to end"});
    cases.push_back('{1, 16'h0000, 16'h0000, 16'h0000, 16'h4000, 16'h4000, "start and end 0"});
    cases.push_back('{1, 16'h1000, 16'h9000, 16'h4001, 16'h4000, 16'h8000, "ramps one too wide"});
    cases.push_back('{1, 16'h1000, 16'h9000, 16'h4000, 16'h4000, 16'h0000, "ramps fit exactly"});
    cases.push_back('{1, 16'hF000, 16'h1000, 16'h7001, 16'h0000, 16'h8000, "wrapping, ramps too wide"});
    cases.push_back('{1, 16'hF000, 16'h1000, 16'h7000, 16'h0000, 16'h0000, "wrapping, ramps fit"});
    cases.push_back('{1, 16'h0001, 16'h0000, 16'h0000, 16'h1000, 16'h0000, "whole cycle but one"});
    cases.push_back('{1, 16'h0001, 16'h0000, 16'h0001, 16'h1000, 16'h8000, "whole cycle, ramp 1"});
    cases.push_back('{1, 16'h7777, 16'h7777, 16'h8001, 16'h9000, 16'hE000, "all three"});
    foreach (cases[i]) window_case(cases[i], 1'b1);

    // gating off passes whatever the window holds
    foreach (cases[i]) begin
      window_t w;
      w         = cases[i];
      w.gate    = 1'b0;
      w.reasons = 16'h0;
      w.what    = {"gating off, ", cases[i].what};
      window_case(w, 1'b1);
    end

    // the ECG enable off passes whatever the window holds
    if (ECG != 0) ecg_switch_off(2'd3);
    foreach (cases[i]) begin
      window_t w;
      w      = cases[i];
      w.what = {"ECG enable off, ", cases[i].what};
      window_case(w, 1'b0);
    end
    if (ECG != 0) ecg_switch_on(2'd1, "ECG enable for the slope");

    // the slope of random sets against the formula
    n_pass = 0;
    for (int k = 0; k < 160; k++) begin
      window_t w;
      w.gate  = 1'($urandom());
      w.start = 16'($urandom());
      w.stop  = w.start + 16'($urandom_range(1, 16'hFFFF));
      case ($urandom_range(3))
        0: w.ramp = 16'($urandom_range(3));
        1: w.ramp = 16'($urandom());
        default: w.ramp = 16'($urandom_range((65536 - int'(16'(w.stop - w.start))) / 2));
      endcase
      case ($urandom_range(3))
        0: w.floor = 16'($urandom_range(16'h7FFD, 16'h8002));
        1: w.floor = 16'($urandom_range(2));
        2: w.floor = 16'($urandom());
        default: w.floor = 16'($urandom_range(16'h8000));
      endcase
      ecg_set_window(w);
      ecg_shadow();
      if ($urandom_range(1) == 0) begin
        do_enable($sformatf("slope %0d, enable", k), passed);
        if (passed) disable_block();
      end else begin
        m.ecg_gate = 1'b0;
        wr(A_ECG_GATE, 32'h0);
        do_enable($sformatf("slope %0d, enable before the commit", k), passed);
        check(passed, "enable before a slope commit");
        m.ecg_gate = w.gate;
        wr(A_ECG_GATE, 32'(w.gate));
        do_commit($sformatf("slope %0d, commit", k), passed);
        if (passed) wr(A_CMD, CMD_CANCEL);
        disable_block();
      end
      if (passed) begin
        n_pass++;
        rd(A_DRV_ECG_SLOPE, r);
        check(r == model_slope(), $sformatf("slope %0d: DRV_ECG_SLOPE %08h, expected %08h", k, r,
                                            model_slope()));
      end
    end
    check(n_pass > 60, $sformatf("%0d random sets passed", n_pass));
    if (ECG != 0) ecg_switch_off(2'd0);
    drain_events();
  endtask

  // ==========================================================================
  // Test: ECG events
  // ==========================================================================
  ev_t ecg_sent[$];
  ev_t ecg_moved[$];
  int  ecgm_wait;
  int  ecgm_wait_max;
  int  ecgm_drops;

  // Every event that leaves the ECG queue must be the oldest one sent
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_evt.mbt_reg_ecg_slot_take) begin
        ecg_moved.push_back('{dut.u_evt.mbt_reg_ecg_slot[7:0], dut.u_evt.mbt_reg_ecg_slot[23:8],
                              dut.u_evt.mbt_reg_ecg_slot[55:24]});
      end
      if (dut.u_evt.mbt_reg_ecg_slot_valid && !dut.u_evt.mbt_reg_ecg_slot_take) begin
        ecgm_wait++;
        if (ecgm_wait > ecgm_wait_max) ecgm_wait_max = ecgm_wait;
      end else begin
        ecgm_wait = 0;
      end
      if (dut.u_evt.mbt_reg_ecg_slot_drop) ecgm_drops++;
    end
  end

  // ECG event raised from the next cycle on, with a new ingest sequence
  // number, left valid for the caller to end
  task automatic ecg_raise();
    logic [7:0] code;
    @(negedge clk);
    code          = 8'h11 + 8'($urandom_range(2));
    ing_seq_next  = ing_seq_next + 16'd1;
    glk_seq_next  = ing_seq_next;
    ecg_evt_valid = 1'b1;
    ecg_evt_code  = code;
    ecg_evt_data  = $urandom();
    if (ECG != 0) ecg_sent.push_back('{code, ing_seq_next, ecg_evt_data});
  endtask

  // one ECG event in the next cycle
  task automatic ecg_event();
    ecg_raise();
    @(negedge clk);
    ecg_evt_valid = 1'b0;
  endtask

  // Two ECG events in consecutive cycles and the next pair 64 cycles after
  // the first, the most the unit raises
  task automatic ecg_pair();
    ecg_raise();
    @(negedge clk);
    ecg_evt_code = 8'h13;
    ecg_evt_data = $urandom();
    if (ECG != 0) ecg_sent.push_back('{8'h13, ing_seq_next, ecg_evt_data});
    @(negedge clk);
    ecg_evt_valid = 1'b0;
    repeat (61) @(negedge clk);
  endtask

  task automatic check_ecg_moved(input string what);
    check(ecg_moved.size() == ecg_sent.size(), $sformatf(
          "%s: %0d ECG events moved, %0d sent", what, ecg_moved.size(), ecg_sent.size()));
    while (ecg_moved.size() != 0 && ecg_sent.size() != 0) begin
      check(ecg_moved[0] == ecg_sent[0], $sformatf("%s: ECG event %02h %04h %08h, expected %02h %04h %08h",
            what, ecg_moved[0].code, ecg_moved[0].seq, ecg_moved[0].data, ecg_sent[0].code,
            ecg_sent[0].seq, ecg_sent[0].data));
      void'(ecg_moved.pop_front());
      void'(ecg_sent.pop_front());
    end
    ecg_moved.delete();
    ecg_sent.delete();
  endtask

  task automatic test_ecg_events();
    logic [31:0] r;
    bit err, v, flooding;
    int ws, ws_max, n_ecg;
    logic [7:0] c;
    logic [15:0] sq;
    logic [31:0] d;
    ev_t popped[$];

    ecgm_wait     = 0;
    ecgm_wait_max = 0;
    ecgm_drops    = 0;

    // alone: each event reaches the FIFO in order with its data and the
    // sequence number of the cycle it arrived in
    for (int k = 0; k < 6; k++) ecg_pair();
    for (int k = 0; k < 4; k++) begin
      ecg_event();
      repeat (32 + $urandom_range(40)) @(negedge clk);
    end
    idle(8);
    rd(A_EVT_STATUS, r);
    check(r[5:0] == 6'(ecg_sent.size()), $sformatf("%0d events in the FIFO, %0d sent", r[5:0],
                                                  ecg_sent.size()));
    v = 1'b1;
    n_ecg = 0;
    while (v) begin
      pop(v, c, sq, d);
      if (v) begin
        check(ecg_sent.size() > n_ecg && c == ecg_sent[n_ecg].code && sq == ecg_sent[n_ecg].seq &&
              d == ecg_sent[n_ecg].data, $sformatf("ECG event %0d in the FIFO: %02h %04h %08h", n_ecg,
                                                    c, sq, d));
        n_ecg++;
      end
    end
    check(n_ecg == ecg_sent.size(), $sformatf("%0d ECG events popped, %0d sent", n_ecg,
                                              ecg_sent.size()));
    check_ecg_moved("alone");
    rd(A_EVT_DROPS, r);
    check(r == 0, "no drop");

    // with ingest, checker and link raising an event in every cycle and
    // refused accesses back to back, ECG pairs at the largest rate still
    // leave their queue, in order and within the own place's bound
    pushed   = 0;
    ws_max   = 0;
    flooding = 1'b1;
    fork
      begin
        for (int k = 0; k < 12; k++) ecg_pair();
        flooding = 1'b0;
      end
      begin
        while (flooding) begin
          @(negedge clk);
          for (int i = 0; i < 4; i++) begin
            src_valid[i] = (i != 1);
            src_code[i]  = 8'h10 * 8'(i + 1) + 8'h01;
            src_seq[i]   = 16'(pushed);
            src_data[i]  = $urandom();
          end
          pushed++;
        end
        @(negedge clk);
        src_valid = 4'h0;
      end
      begin
        while (flooding) begin
          apb(1'b1, A_FEATURE, 32'h0, 4'hF, r, err, ws);
          check(err, "flood: FEATURE write accepted");
          if (ws > ws_max) ws_max = ws;
        end
      end
    join
    idle(40);
    check_ecg_moved("flood");
    check(ecgm_drops == 0, "flood: ECG event dropped before the FIFO");
    check(ecgm_wait_max <= 24, $sformatf("flood: an ECG event waited %0d cycles", ecgm_wait_max));
    check(ws_max <= 24, $sformatf("flood: a refused access took %0d wait states", ws_max));
    $display("ECG flood: longest ECG wait %0d cycles, refused access at most %0d wait states",
             ecgm_wait_max, ws_max);
    wr(A_INT_STATUS, 32'h2);
    drain_events();

    if (ECG == 0) begin
      rd(A_EVT_STATUS, r);
      check(r[5:0] == 0, "left out: no ECG event in the FIFO");
    end
  endtask

  // ==========================================================================
  // Test: ECG statistics
  // ==========================================================================
  task automatic test_ecg_stats();
    bit passed;
    int closes;

    check_snapshot("after reset");
    baseline();
    load_set();
    do_enable("ECG stats enable", passed);
    check(passed, "ECG stats enable passed");

    // R waves, ignored edges, suspends and reduced records in every rotation
    facts_on     = 1'b1;
    ecg_facts_on = 1'b1;
    ecg_flags_on = 1'b1;
    send_rotation(6, 1'b0);
    send_rotation(8, 1'b1);
    check_snapshot("ECG head rotation");
    check_close_events("ECG head rotation");
    for (int k = 0; k < 8; k++) begin
      send_rotation(3 + $urandom_range(10), 1'b1);
      check_snapshot($sformatf("ECG rotation %0d", k));
      check_close_events($sformatf("ECG rotation %0d", k));
    end

    // a fact in the cycle of a close counts in the new rotation
    for (int k = 0; k < 6; k++) begin
      fork
        send_record(1'b1, 16'($urandom()), 4);
        begin
          ecg_facts_on = 1'b0;
          repeat (k) @(posedge clk);
          ecg_force = 1'b1;
          @(posedge clk);
          ecg_force    = 1'b0;
          ecg_facts_on = 1'b1;
        end
      join
      send_rotation(2, 1'b0);
    end
    check_snapshot("ECG facts at a close");
    check_close_events("ECG facts at a close");

    // R waves go on while the block is disabled, and the enable clears them
    send_rotation(5, 1'b1);
    disable_block();
    idle(300);
    check_snapshot("ECG partial rotation");
    check_close_events("ECG partial rotation");
    do_enable("ECG stats enable again", passed);
    check(passed, "ECG stats enable again passed");
    send_rotation(4, 1'b0);
    send_rotation(4, 1'b1);
    check_snapshot("ECG after the enable clear");
    check_close_events("ECG after the enable clear");

    // saturation of every ECG counter
    facts_on     = 1'b0;
    ecg_facts_on = 1'b0;
    send_record(1'b1, 16'h0100, 0);
    closes = s_closes;
    @(posedge clk);
    ecg_force = 1'b1;
    repeat (65600) @(posedge clk);
    ecg_force = 1'b0;
    @(negedge clk);
    for (int i = 0; i < 3; i++) send_record(1'b0, 16'h0100, 0);
    send_record(1'b1, 16'h0100, 0);
    check(s_closes == closes + 1, "saturated ECG rotation closed");
    check_snapshot("saturated ECG counters");
    check_close_events("ECG saturation");
    ecg_flags_on = 1'b0;
    idle(8);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "apb";
    errors = 0;
    cyc = 0;
    n_cfg_load = 0;
    n_hist_clear = 0;
    n_heat_init = 0;
    n_safe_clear = 0;
    gtab_reqs = 0;
    ztab_reqs = 0;
    void'($urandom(32'd20241));
    env_reset();
    rst_n = 1'b1;
    #0.5;
    rst_n = 1'b0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "apb": test_apb();
      "valid": test_valid();
      "commit": test_commit();
      "commit_heat": test_commit_heat();
      "events": test_events();
      "clear_events": test_clear_events();
      "stats": test_stats();
      "stats_pair": test_stats_pair();
      "stats_slot": test_stats_slot();
      "drain": test_drain();
      "commit_margin": test_commit_margin();
      "event_flood": test_event_flood();
      "ecg_apb": test_ecg_apb();
      "ecg_valid": test_ecg_valid();
      "ecg_events": test_ecg_events();
      "ecg_stats": test_ecg_stats();
      default: begin
        $display("FAIL unknown test %s", test_name);
        errors++;
      end
    endcase

    idle(4);
    if (errors == 0) $display("PASS reg_%s (%0d cycles)", test_name, cyc);
    else $display("FAIL reg_%s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
