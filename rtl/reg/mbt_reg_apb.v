// ============================================================================
// mbt_reg_apb.v : APB4 completer, decode and refusal rules
// ============================================================================

module mbt_reg_apb (
    clk,
    rst_n,
    mbt_psel,
    mbt_penable,
    mbt_pwrite,
    mbt_paddr,
    mbt_pwdata,
    mbt_pstrb,
    mbt_prdata,
    mbt_pready,
    mbt_pslverr,
    mbt_reg_enabled,
    mbt_reg_vbusy,
    mbt_reg_armed,
    mbt_reg_attached,
    mbt_reg_drained,
    mbt_reg_ecg_enable,
    mbt_reg_ecg_tol,
    mbt_reg_ecg_refract,
    mbt_reg_ecg_loss,
    mbt_reg_commit_attach,
    mbt_reg_apb_evt_free,
    mbt_reg_rdata,
    mbt_reg_evt_empty,
    mbt_ing_gtab_rdata,
    mbt_zrf_ztab_rdata,
    mbt_reg_we,
    mbt_reg_waddr,
    mbt_reg_wdata,
    mbt_reg_cmd,
    mbt_reg_evt_pop,
    mbt_reg_apb_evt_push,
    mbt_reg_apb_evt_data,
    mbt_reg_gtab_req,
    mbt_reg_gtab_we,
    mbt_reg_gtab_addr,
    mbt_reg_gtab_wdata,
    mbt_reg_ztab_req,
    mbt_reg_ztab_we,
    mbt_reg_ztab_addr,
    mbt_reg_ztab_wdata
);

  // The includes hold every format of the block, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mbt_defs.vh"
  `include "mbt_reg_defs.vh"
  `include "mbt_ecg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter ORGAN_WINDOW_ON = 1;
  parameter ZREF_ON = 1;
  parameter OPPOSITE_ON = 1;
  parameter BEAM_HARDENING_ON = 1;
  parameter READBACK_ON = 1;
  parameter ECG_ON = 1;

  input wire clk;
  input wire rst_n;

  // APB4
  input wire mbt_psel;
  input wire mbt_penable;
  input wire mbt_pwrite;
  input wire [MBT_REG_AW-1:0] mbt_paddr;
  input wire [31:0] mbt_pwdata;
  input wire [3:0] mbt_pstrb;
  output reg [31:0] mbt_prdata;
  output reg mbt_pready;
  output reg mbt_pslverr;

  // unit state
  input wire mbt_reg_enabled;
  input wire mbt_reg_vbusy;
  input wire mbt_reg_armed;
  input wire mbt_reg_attached;
  input wire mbt_reg_drained;
  input wire mbt_reg_ecg_enable;
  input wire [MBT_ECG_TOL_W-1:0] mbt_reg_ecg_tol;
  input wire [MBT_ECG_TIME_W-1:0] mbt_reg_ecg_refract;
  input wire [MBT_ECG_TIME_W-1:0] mbt_reg_ecg_loss;
  input wire mbt_reg_commit_attach;
  input wire mbt_reg_apb_evt_free;
  input wire [MBT_WORD_W-1:0] mbt_reg_rdata;
  input wire mbt_reg_evt_empty;
  input wire [MBT_GTAB_W-1:0] mbt_ing_gtab_rdata;
  input wire [MBT_ZTAB_W-1:0] mbt_zrf_ztab_rdata;

  // register file and commands
  output wire mbt_reg_we;
  output wire [MBT_REG_WA_W-1:0] mbt_reg_waddr;
  output wire [MBT_WORD_W-1:0] mbt_reg_wdata;
  output wire [MBT_CMD_W-1:0] mbt_reg_cmd;
  output wire mbt_reg_evt_pop;
  output wire mbt_reg_apb_evt_push;
  output wire [MBT_EVT_DATA_W-1:0] mbt_reg_apb_evt_data;

  // tables
  output reg mbt_reg_gtab_req;
  output reg mbt_reg_gtab_we;
  output reg [MBT_GTAB_AW-1:0] mbt_reg_gtab_addr;
  output reg [MBT_GTAB_W-1:0] mbt_reg_gtab_wdata;
  output reg mbt_reg_ztab_req;
  output reg mbt_reg_ztab_we;
  output reg [MBT_ZTAB_AW-1:0] mbt_reg_ztab_addr;
  output reg [MBT_ZTAB_W-1:0] mbt_reg_ztab_wdata;

  // ==========================================================================
  // Register classes
  // ==========================================================================
  localparam CLASS_W = 3;
  localparam C_NONE = 3'd0;  // unmapped
  localparam C_RO = 3'd1;
  localparam C_RW = 3'd2;  // no lock
  localparam C_STATIC = 3'd3;
  localparam C_SHADOW = 3'd4;
  localparam C_CMD = 3'd5;
  localparam C_POP = 3'd6;
  localparam C_OFF = 3'd7;  // feature left out

  localparam [CLASS_W-1:0] C_BHC = (BEAM_HARDENING_ON != 0) ? C_STATIC : C_OFF;
  localparam [CLASS_W-1:0] C_RB_STATIC = (READBACK_ON != 0) ? C_STATIC : C_OFF;
  localparam [CLASS_W-1:0] C_RB_SHADOW = (READBACK_ON != 0) ? C_SHADOW : C_OFF;
  localparam [CLASS_W-1:0] C_OPP = (OPPOSITE_ON != 0) ? C_SHADOW : C_OFF;
  localparam [CLASS_W-1:0] C_ORGAN = (ORGAN_WINDOW_ON != 0) ? C_SHADOW : C_OFF;
  localparam [CLASS_W-1:0] C_ZREF = (ZREF_ON != 0) ? C_SHADOW : C_OFF;
  localparam [CLASS_W-1:0] C_ECG_RO = (ECG_ON != 0) ? C_RO : C_OFF;
  localparam [CLASS_W-1:0] C_ECG_STATIC = (ECG_ON != 0) ? C_STATIC : C_OFF;
  localparam [CLASS_W-1:0] C_ECG_SHADOW = (ECG_ON != 0) ? C_SHADOW : C_OFF;

  wire [MBT_REG_WA_W-1:0] mbt_reg_word = mbt_paddr[MBT_REG_WA_W+1:2];
  reg  [     CLASS_W-1:0] mbt_reg_class;

  always @(*) begin
    case (mbt_reg_word)
      MBT_RA_FEATURE, MBT_RA_STATUS, MBT_RA_VAL_RESULT, MBT_RA_SEQ, MBT_RA_HEAT_LIM,
      MBT_RA_HEAT_CHK, MBT_RA_COMMIT_COUNT, MBT_RA_EVT_STATUS, MBT_RA_EVT_HEAD,
      MBT_RA_EVT_DROPS, MBT_RA_DRV_PCAP_MA, MBT_RA_DRV_HEAT_RECIP_LO,
      MBT_RA_DRV_HEAT_RECIP_HI, MBT_RA_DRV_NOM_INCR, MBT_RA_DRV_WINDOW:
      mbt_reg_class = C_RO;
      MBT_RA_STAT_ROTATIONS, MBT_RA_STAT_INFO, MBT_RA_STAT_VIEWS, MBT_RA_STAT_ERRORS,
      MBT_RA_STAT_FRAMES, MBT_RA_STAT_ACKS, MBT_RA_STAT_MONITOR, MBT_RA_STAT_PRED,
      MBT_RA_STAT_USED, MBT_RA_STAT_CUTS, MBT_RA_STAT_BOUND_PH, MBT_RA_STAT_BOUND_BF,
      MBT_RA_STAT_MA_RANGE, MBT_RA_STAT_MA_SUM, MBT_RA_STAT_HEAT_LIM, MBT_RA_STAT_HEAT_CHK,
      MBT_RA_STAT_METRIC_MAX, MBT_RA_STAT_METRIC_SUM, MBT_RA_STAT_ECG_BEATS, MBT_RA_STAT_ECG_GATE:
      mbt_reg_class = C_RO;
      MBT_RA_ECG_STATUS, MBT_RA_ECG_LAST_RR, MBT_RA_ECG_MEAN, MBT_RA_ECG_R_COUNT,
      MBT_RA_DRV_ECG_SLOPE:
      mbt_reg_class = C_ECG_RO;
      MBT_RA_ECG_CTRL, MBT_RA_ECG_TOL, MBT_RA_ECG_REFRACT, MBT_RA_ECG_LOSS:
      mbt_reg_class = C_ECG_STATIC;
      MBT_RA_ECG_GATE, MBT_RA_ECG_WINDOW, MBT_RA_ECG_RAMP, MBT_RA_ECG_FLOOR:
      mbt_reg_class = C_ECG_SHADOW;
      MBT_RA_EVT_DATA: mbt_reg_class = C_POP;
      MBT_RA_CMD: mbt_reg_class = C_CMD;
      MBT_RA_INT_STATUS, MBT_RA_INT_ENABLE: mbt_reg_class = C_RW;
      MBT_RA_GEOMETRY, MBT_RA_NVIEWS, MBT_RA_LOOKAHEAD, MBT_RA_SCAN_MODE, MBT_RA_KV_SEL,
      MBT_RA_KV0, MBT_RA_KV0_LIMITS, MBT_RA_KV1, MBT_RA_KV1_LIMITS, MBT_RA_KV2,
      MBT_RA_KV2_LIMITS, MBT_RA_KV3, MBT_RA_KV3_LIMITS, MBT_RA_HEAT_KCOOL, MBT_RA_HEAT_KHEAT,
      MBT_RA_HEAT_SHIFT, MBT_RA_HEAT_INIT, MBT_RA_ACK_DEADLINE, MBT_RA_VIEW_PERIOD,
      MBT_RA_FIT_DET_FLOOR:
      mbt_reg_class = C_STATIC;
      MBT_RA_BHC_C1, MBT_RA_BHC_C2, MBT_RA_BHC_C3: mbt_reg_class = C_BHC;
      MBT_RA_LOOP_LATENCY: mbt_reg_class = C_RB_STATIC;
      MBT_RA_MA_REF, MBT_RA_GAMMA, MBT_RA_P_REF, MBT_RA_SLEW_UP, MBT_RA_SLEW_DOWN,
      MBT_RA_POWER_CAP, MBT_RA_HEAT_LIMIT, MBT_RA_BUDGET, MBT_RA_FALLBACK:
      mbt_reg_class = C_SHADOW;
      MBT_RA_BLEND, MBT_RA_OPP_WEIGHT: mbt_reg_class = C_OPP;
      MBT_RA_ORGAN_START, MBT_RA_ORGAN_WIDTH, MBT_RA_ORGAN_RAMP, MBT_RA_ORGAN_FLOOR:
      mbt_reg_class = C_ORGAN;
      MBT_RA_Z_ORIGIN, MBT_RA_Z_SCALE: mbt_reg_class = C_ZREF;
      MBT_RA_RB_TOL, MBT_RA_RB_COUNT: mbt_reg_class = C_RB_SHADOW;
      default: mbt_reg_class = C_NONE;
    endcase
  end

  // ==========================================================================
  // Decision
  // ==========================================================================
  localparam STATE_W = 2;
  localparam A_IDLE = 2'd0;
  localparam A_TABLE = 2'd1;
  localparam A_DONE = 2'd2;
  localparam TAB_CNT_W = 2;

  reg [STATE_W-1:0] mbt_reg_state;
  reg [TAB_CNT_W-1:0] mbt_reg_tab_count;
  reg mbt_reg_tab_is_z;

  wire mbt_reg_win_reg = (mbt_paddr[15:12] == 4'h0);
  wire mbt_reg_win_z = (mbt_paddr[15:14] == 2'b01) && (ZREF_ON != 0);
  wire mbt_reg_win_g = mbt_paddr[15];
  wire mbt_reg_win_table = mbt_reg_win_z || mbt_reg_win_g;
  wire [CLASS_W-1:0] mbt_reg_cls = mbt_reg_win_reg ? mbt_reg_class : C_NONE;

  wire mbt_reg_decide = (mbt_reg_state == A_IDLE) && mbt_psel && mbt_penable && mbt_reg_apb_evt_free;
  wire mbt_reg_strobe_bad = mbt_pwrite && (mbt_pstrb != 4'hF);
  wire mbt_reg_lock_static = mbt_reg_enabled || mbt_reg_vbusy || !mbt_reg_drained || mbt_reg_attached;
  wire mbt_reg_lock_shadow = mbt_reg_armed || mbt_reg_attached || mbt_reg_vbusy;

  // command rules
  wire [MBT_CMD_W-1:0] mbt_reg_cmd_bits = mbt_pwdata[MBT_CMD_W-1:0];
  wire                 mbt_reg_cmd_onehot = (mbt_reg_cmd_bits != {MBT_CMD_W{1'b0}}) &&
      ((mbt_reg_cmd_bits & (mbt_reg_cmd_bits - 1'b1)) == {MBT_CMD_W{1'b0}});
  reg [MBT_CMD_W-1:0] mbt_reg_cmd_allowed;

  always @(*) begin
    mbt_reg_cmd_allowed = {MBT_CMD_W{1'b0}};
    mbt_reg_cmd_allowed[MBT_CMD_ENABLE] = !mbt_reg_enabled && !mbt_reg_vbusy;
    mbt_reg_cmd_allowed[MBT_CMD_DISABLE] = 1'b1;
    mbt_reg_cmd_allowed[MBT_CMD_COMMIT]     = mbt_reg_enabled && !mbt_reg_vbusy && !mbt_reg_armed &&
        !mbt_reg_attached;
    mbt_reg_cmd_allowed[MBT_CMD_CANCEL] = mbt_reg_armed && !mbt_reg_commit_attach;
    mbt_reg_cmd_allowed[MBT_CMD_HIST_CLEAR] = !mbt_reg_enabled && !mbt_reg_vbusy && mbt_reg_drained &&
        !mbt_reg_attached;
    mbt_reg_cmd_allowed[MBT_CMD_SAFE_CLEAR] = 1'b1;
  end

  wire                    mbt_reg_cmd_ok = mbt_reg_cmd_onehot && ((mbt_reg_cmd_bits & mbt_reg_cmd_allowed) != {MBT_CMD_W{1'b0}});

  // ECG rules, on top of the static lock
  localparam [MBT_ECG_TIME_W-1:0] REFRACT_MIN = MBT_ECG_REFRACT_MIN;

  wire mbt_reg_ecg_static = (mbt_reg_cls == C_STATIC) && mbt_pwrite;
  wire mbt_reg_ecg_ctrl_on = mbt_reg_ecg_static && (mbt_reg_word == MBT_RA_ECG_CTRL) &&
      mbt_pwdata[MBT_ECGC_ENABLE];
  wire mbt_reg_ecg_limits = mbt_reg_ecg_static && ((mbt_reg_word == MBT_RA_ECG_TOL) ||
      (mbt_reg_word == MBT_RA_ECG_REFRACT) || (mbt_reg_word == MBT_RA_ECG_LOSS));
  wire mbt_reg_ecg_locked = mbt_reg_ecg_enable && (mbt_reg_ecg_ctrl_on || mbt_reg_ecg_limits);
  wire mbt_reg_ecg_invalid = (mbt_reg_ecg_tol == {MBT_ECG_TOL_W{1'b0}}) ||
      (mbt_reg_ecg_tol >= MBT_ECG_TOL_ONE) || (mbt_reg_ecg_refract < REFRACT_MIN) ||
      (mbt_reg_ecg_refract >= mbt_reg_ecg_loss);

  // refusal in order of precedence
  reg mbt_reg_refuse;
  reg [MBT_APBREF_W-1:0] mbt_reg_refuse_code;

  always @(*) begin
    mbt_reg_refuse      = 1'b1;
    mbt_reg_refuse_code = MBT_APBREF_UNMAPPED;
    if (!mbt_reg_win_table && (mbt_reg_cls == C_NONE)) begin
      mbt_reg_refuse_code = MBT_APBREF_UNMAPPED;
    end else if (mbt_reg_cls == C_OFF) begin
      mbt_reg_refuse = 1'b0;
    end else if (mbt_pwrite && ((mbt_reg_cls == C_RO) || (mbt_reg_cls == C_POP))) begin
      mbt_reg_refuse_code = MBT_APBREF_READ_ONLY;
    end else if (mbt_reg_strobe_bad) begin
      mbt_reg_refuse_code = MBT_APBREF_STROBE;
    end else if ((mbt_reg_win_table || ((mbt_reg_cls == C_STATIC) && mbt_pwrite)) && mbt_reg_lock_static) begin
      mbt_reg_refuse_code = MBT_APBREF_STATIC;
    end else if ((mbt_reg_cls == C_SHADOW) && mbt_pwrite && mbt_reg_lock_shadow) begin
      mbt_reg_refuse_code = MBT_APBREF_SHADOW;
    end else if ((mbt_reg_cls == C_CMD) && mbt_pwrite && !mbt_reg_cmd_ok) begin
      mbt_reg_refuse_code = MBT_APBREF_COMMAND;
    end else if (mbt_reg_ecg_locked) begin
      mbt_reg_refuse_code = MBT_APBREF_ECG_LOCKED;
    end else if (mbt_reg_ecg_ctrl_on && mbt_reg_ecg_invalid) begin
      mbt_reg_refuse_code = MBT_APBREF_ECG_INVALID;
    end else begin
      mbt_reg_refuse = 1'b0;
    end
  end

  wire mbt_reg_accept = mbt_reg_decide && !mbt_reg_refuse;
  wire mbt_reg_write = mbt_reg_accept && !mbt_reg_win_table && mbt_pwrite &&
      ((mbt_reg_cls == C_RW) || (mbt_reg_cls == C_STATIC) || (mbt_reg_cls == C_SHADOW));

  assign mbt_reg_we = mbt_reg_write;
  assign mbt_reg_waddr = mbt_reg_word;
  assign mbt_reg_wdata = mbt_pwdata;
  assign mbt_reg_cmd          = (mbt_reg_accept && !mbt_reg_win_table && mbt_pwrite && (mbt_reg_cls == C_CMD)) ?
      mbt_reg_cmd_bits : {MBT_CMD_W{1'b0}};
  assign mbt_reg_evt_pop      = mbt_reg_accept && !mbt_reg_win_table && !mbt_pwrite && (mbt_reg_cls == C_POP) &&
      !mbt_reg_evt_empty;
  assign mbt_reg_apb_evt_push = mbt_reg_decide && mbt_reg_refuse;
  assign mbt_reg_apb_evt_data = {
    {(MBT_EVT_DATA_W - MBT_APBREF_CODE_LSB - MBT_APBREF_W) {1'b0}},
    mbt_reg_refuse_code,
    mbt_pwrite,
    mbt_paddr
  };

  // ==========================================================================
  // Transfer state
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_state     <= A_IDLE;
      mbt_reg_tab_count <= {TAB_CNT_W{1'b0}};
      mbt_reg_tab_is_z  <= 1'b0;
      mbt_prdata        <= 32'd0;
      mbt_pready        <= 1'b0;
      mbt_pslverr       <= 1'b0;
    end else begin
      case (mbt_reg_state)
        A_IDLE: begin
          if (mbt_reg_decide) begin
            mbt_reg_tab_is_z <= mbt_reg_win_z;
            if (mbt_reg_refuse) begin
              mbt_reg_state <= A_DONE;
              mbt_pready    <= 1'b1;
              mbt_pslverr   <= 1'b1;
            end else if (mbt_reg_win_table && !mbt_pwrite) begin
              mbt_reg_state     <= A_TABLE;
              mbt_reg_tab_count <= MBT_TAB_RD_LAT[TAB_CNT_W-1:0];
            end else begin
              mbt_reg_state <= A_DONE;
              mbt_pready    <= 1'b1;
              if (!mbt_pwrite && !mbt_reg_win_table) begin
                mbt_prdata <= mbt_reg_rdata;
              end
            end
          end
        end
        A_TABLE: begin
          if (mbt_reg_tab_count == {TAB_CNT_W{1'b0}}) begin
            mbt_reg_state <= A_DONE;
            mbt_pready    <= 1'b1;
            mbt_prdata    <= mbt_reg_tab_is_z ? {16'h0000, mbt_zrf_ztab_rdata} : mbt_ing_gtab_rdata;
          end else begin
            mbt_reg_tab_count <= mbt_reg_tab_count - 1'b1;
          end
        end
        default: begin
          mbt_reg_state <= A_IDLE;
          mbt_prdata    <= 32'd0;
          mbt_pready    <= 1'b0;
          mbt_pslverr   <= 1'b0;
        end
      endcase
    end
  end

  // ==========================================================================
  // Table requests
  // ==========================================================================
  wire mbt_reg_table_go = mbt_reg_accept && mbt_reg_win_table;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbt_reg_gtab_req   <= 1'b0;
      mbt_reg_gtab_we    <= 1'b0;
      mbt_reg_gtab_addr  <= {MBT_GTAB_AW{1'b0}};
      mbt_reg_gtab_wdata <= {MBT_GTAB_W{1'b0}};
      mbt_reg_ztab_req   <= 1'b0;
      mbt_reg_ztab_we    <= 1'b0;
      mbt_reg_ztab_addr  <= {MBT_ZTAB_AW{1'b0}};
      mbt_reg_ztab_wdata <= {MBT_ZTAB_W{1'b0}};
    end else begin
      mbt_reg_gtab_req <= mbt_reg_table_go && mbt_reg_win_g;
      mbt_reg_ztab_req <= mbt_reg_table_go && mbt_reg_win_z;
      if (mbt_reg_table_go && mbt_reg_win_g) begin
        mbt_reg_gtab_we    <= mbt_pwrite;
        mbt_reg_gtab_addr  <= mbt_paddr[MBT_GTAB_AW+1:2];
        mbt_reg_gtab_wdata <= mbt_pwdata;
      end
      if (mbt_reg_table_go && mbt_reg_win_z) begin
        mbt_reg_ztab_we    <= mbt_pwrite;
        mbt_reg_ztab_addr  <= mbt_paddr[MBT_ZTAB_AW+1:2];
        mbt_reg_ztab_wdata <= mbt_pwdata[MBT_ZTAB_W-1:0];
      end
    end
  end

endmodule
