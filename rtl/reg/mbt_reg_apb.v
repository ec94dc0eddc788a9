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
    mbt_ang_commit_attached,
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
  /* verilator lint_on UNUSEDPARAM */

  parameter ORGAN_WINDOW_ON = 1;
  parameter ZREF_ON = 1;
  parameter OPPOSITE_ON = 1;
  parameter BEAM_HARDENING_ON = 1;
  parameter READBACK_ON = 1;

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
  input wire mbt_ang_commit_attached;
  input wire mbt_reg_apb_evt_free;
  input wire [31:0] mbt_reg_rdata;
  input wire mbt_reg_evt_empty;
  input wire [MBT_GTAB_W-1:0] mbt_ing_gtab_rdata;
  input wire [MBT_ZTAB_W-1:0] mbt_zrf_ztab_rdata;

  // register file and commands
  output wire mbt_reg_we;
  output wire [MBT_REG_WA_W-1:0] mbt_reg_waddr;
  output wire [31:0] mbt_reg_wdata;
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

  wire [MBT_REG_WA_W-1:0] word = mbt_paddr[MBT_REG_WA_W+1:2];
  reg  [     CLASS_W-1:0] reg_class;

  always @(*) begin
    case (word)
      MBT_RA_FEATURE, MBT_RA_STATUS, MBT_RA_VAL_RESULT, MBT_RA_SEQ, MBT_RA_HEAT_LIM,
      MBT_RA_HEAT_CHK, MBT_RA_COMMIT_COUNT, MBT_RA_EVT_STATUS, MBT_RA_EVT_HEAD,
      MBT_RA_EVT_DROPS, MBT_RA_DRV_PCAP_MA, MBT_RA_DRV_HEAT_RECIP_LO,
      MBT_RA_DRV_HEAT_RECIP_HI, MBT_RA_DRV_NOM_INCR, MBT_RA_DRV_WINDOW:
      reg_class = C_RO;
      MBT_RA_STAT_ROTATIONS, MBT_RA_STAT_INFO, MBT_RA_STAT_VIEWS, MBT_RA_STAT_ERRORS,
      MBT_RA_STAT_FRAMES, MBT_RA_STAT_ACKS, MBT_RA_STAT_MONITOR, MBT_RA_STAT_PRED,
      MBT_RA_STAT_USED, MBT_RA_STAT_CUTS, MBT_RA_STAT_BOUND_PH, MBT_RA_STAT_BOUND_BF,
      MBT_RA_STAT_MA_RANGE, MBT_RA_STAT_MA_SUM, MBT_RA_STAT_HEAT_LIM, MBT_RA_STAT_HEAT_CHK,
      MBT_RA_STAT_METRIC_MAX, MBT_RA_STAT_METRIC_SUM:
      reg_class = C_RO;
      MBT_RA_EVT_DATA: reg_class = C_POP;
      MBT_RA_CMD: reg_class = C_CMD;
      MBT_RA_INT_STATUS, MBT_RA_INT_ENABLE: reg_class = C_RW;
      MBT_RA_GEOMETRY, MBT_RA_NVIEWS, MBT_RA_LOOKAHEAD, MBT_RA_SCAN_MODE, MBT_RA_KV_SEL,
      MBT_RA_KV0, MBT_RA_KV0_LIMITS, MBT_RA_KV1, MBT_RA_KV1_LIMITS, MBT_RA_KV2,
      MBT_RA_KV2_LIMITS, MBT_RA_KV3, MBT_RA_KV3_LIMITS, MBT_RA_HEAT_KCOOL, MBT_RA_HEAT_KHEAT,
      MBT_RA_HEAT_SHIFT, MBT_RA_HEAT_INIT, MBT_RA_ACK_DEADLINE, MBT_RA_VIEW_PERIOD,
      MBT_RA_FIT_DET_FLOOR:
      reg_class = C_STATIC;
      MBT_RA_BHC_C1, MBT_RA_BHC_C2, MBT_RA_BHC_C3: reg_class = C_BHC;
      MBT_RA_LOOP_LATENCY: reg_class = C_RB_STATIC;
      MBT_RA_MA_REF, MBT_RA_GAMMA, MBT_RA_P_REF, MBT_RA_SLEW_UP, MBT_RA_SLEW_DOWN,
      MBT_RA_POWER_CAP, MBT_RA_HEAT_LIMIT, MBT_RA_BUDGET, MBT_RA_FALLBACK:
      reg_class = C_SHADOW;
      MBT_RA_BLEND, MBT_RA_OPP_WEIGHT: reg_class = C_OPP;
      MBT_RA_ORGAN_START, MBT_RA_ORGAN_WIDTH, MBT_RA_ORGAN_RAMP, MBT_RA_ORGAN_FLOOR:
      reg_class = C_ORGAN;
      MBT_RA_Z_ORIGIN, MBT_RA_Z_SCALE: reg_class = C_ZREF;
      MBT_RA_RB_TOL, MBT_RA_RB_COUNT: reg_class = C_RB_SHADOW;
      default: reg_class = C_NONE;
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

  reg [STATE_W-1:0] state;
  reg [TAB_CNT_W-1:0] tab_count;
  reg tab_is_z;

  wire win_reg = (mbt_paddr[15:12] == 4'h0);
  wire win_z = (mbt_paddr[15:14] == 2'b01) && (ZREF_ON != 0);
  wire win_g = mbt_paddr[15];
  wire win_table = win_z || win_g;
  wire [CLASS_W-1:0] cls = win_reg ? reg_class : C_NONE;

  wire decide = (state == A_IDLE) && mbt_psel && mbt_penable && mbt_reg_apb_evt_free;
  wire strobe_bad = mbt_pwrite && (mbt_pstrb != 4'hF);
  wire lock_static = mbt_reg_enabled || mbt_reg_vbusy || !mbt_reg_drained || mbt_reg_attached;
  wire lock_shadow = mbt_reg_armed || mbt_reg_attached || mbt_reg_vbusy;

  // command rules
  wire [MBT_CMD_W-1:0] cmd_bits = mbt_pwdata[MBT_CMD_W-1:0];
  wire                 cmd_onehot = (cmd_bits != {MBT_CMD_W{1'b0}}) &&
      ((cmd_bits & (cmd_bits - 1'b1)) == {MBT_CMD_W{1'b0}});
  reg [MBT_CMD_W-1:0] cmd_allowed;

  always @(*) begin
    cmd_allowed = {MBT_CMD_W{1'b0}};
    cmd_allowed[MBT_CMD_ENABLE] = !mbt_reg_enabled && !mbt_reg_vbusy;
    cmd_allowed[MBT_CMD_DISABLE] = 1'b1;
    cmd_allowed[MBT_CMD_COMMIT]     = mbt_reg_enabled && !mbt_reg_vbusy && !mbt_reg_armed &&
        !mbt_reg_attached;
    cmd_allowed[MBT_CMD_CANCEL] = mbt_reg_armed && !mbt_ang_commit_attached;
    cmd_allowed[MBT_CMD_HIST_CLEAR] = !mbt_reg_enabled && !mbt_reg_vbusy && mbt_reg_drained &&
        !mbt_reg_attached;
    cmd_allowed[MBT_CMD_SAFE_CLEAR] = 1'b1;
  end

  wire                    cmd_ok = cmd_onehot && ((cmd_bits & cmd_allowed) != {MBT_CMD_W{1'b0}});

  // refusal in order of precedence
  reg                     refuse;
  reg  [MBT_APBREF_W-1:0] refuse_code;

  always @(*) begin
    refuse      = 1'b1;
    refuse_code = MBT_APBREF_UNMAPPED;
    if (!win_table && (cls == C_NONE)) begin
      refuse_code = MBT_APBREF_UNMAPPED;
    end else if (cls == C_OFF) begin
      refuse = 1'b0;
    end else if (mbt_pwrite && ((cls == C_RO) || (cls == C_POP))) begin
      refuse_code = MBT_APBREF_READ_ONLY;
    end else if (strobe_bad) begin
      refuse_code = MBT_APBREF_STROBE;
    end else if ((win_table || ((cls == C_STATIC) && mbt_pwrite)) && lock_static) begin
      refuse_code = MBT_APBREF_STATIC;
    end else if ((cls == C_SHADOW) && mbt_pwrite && lock_shadow) begin
      refuse_code = MBT_APBREF_SHADOW;
    end else if ((cls == C_CMD) && mbt_pwrite && !cmd_ok) begin
      refuse_code = MBT_APBREF_COMMAND;
    end else begin
      refuse = 1'b0;
    end
  end

  wire accept = decide && !refuse;
  wire reg_write = accept && !win_table && mbt_pwrite &&
      ((cls == C_RW) || (cls == C_STATIC) || (cls == C_SHADOW));

  assign mbt_reg_we = reg_write;
  assign mbt_reg_waddr = word;
  assign mbt_reg_wdata = mbt_pwdata;
  assign mbt_reg_cmd          = (accept && !win_table && mbt_pwrite && (cls == C_CMD)) ?
      cmd_bits : {MBT_CMD_W{1'b0}};
  assign mbt_reg_evt_pop      = accept && !win_table && !mbt_pwrite && (cls == C_POP) &&
      !mbt_reg_evt_empty;
  assign mbt_reg_apb_evt_push = decide && refuse;
  assign mbt_reg_apb_evt_data = {
    {(MBT_EVT_DATA_W - MBT_APBREF_CODE_LSB - MBT_APBREF_W) {1'b0}},
    refuse_code,
    mbt_pwrite,
    mbt_paddr
  };

  // ==========================================================================
  // Transfer state
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= A_IDLE;
      tab_count   <= {TAB_CNT_W{1'b0}};
      tab_is_z    <= 1'b0;
      mbt_prdata  <= 32'd0;
      mbt_pready  <= 1'b0;
      mbt_pslverr <= 1'b0;
    end else begin
      case (state)
        A_IDLE: begin
          if (decide) begin
            tab_is_z <= win_z;
            if (refuse) begin
              state       <= A_DONE;
              mbt_pready  <= 1'b1;
              mbt_pslverr <= 1'b1;
            end else if (win_table && !mbt_pwrite) begin
              state     <= A_TABLE;
              tab_count <= MBT_TAB_RD_LAT[TAB_CNT_W-1:0];
            end else begin
              state      <= A_DONE;
              mbt_pready <= 1'b1;
              if (!mbt_pwrite && !win_table) begin
                mbt_prdata <= mbt_reg_rdata;
              end
            end
          end
        end
        A_TABLE: begin
          if (tab_count == {TAB_CNT_W{1'b0}}) begin
            state      <= A_DONE;
            mbt_pready <= 1'b1;
            mbt_prdata <= tab_is_z ? {16'h0000, mbt_zrf_ztab_rdata} : mbt_ing_gtab_rdata;
          end else begin
            tab_count <= tab_count - 1'b1;
          end
        end
        default: begin
          state       <= A_IDLE;
          mbt_prdata  <= 32'd0;
          mbt_pready  <= 1'b0;
          mbt_pslverr <= 1'b0;
        end
      endcase
    end
  end

  // ==========================================================================
  // Table requests
  // ==========================================================================
  wire table_go = accept && win_table;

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
      mbt_reg_gtab_req <= table_go && win_g;
      mbt_reg_ztab_req <= table_go && win_z;
      if (table_go && win_g) begin
        mbt_reg_gtab_we    <= mbt_pwrite;
        mbt_reg_gtab_addr  <= mbt_paddr[MBT_GTAB_AW+1:2];
        mbt_reg_gtab_wdata <= mbt_pwdata;
      end
      if (table_go && win_z) begin
        mbt_reg_ztab_we    <= mbt_pwrite;
        mbt_reg_ztab_addr  <= mbt_paddr[MBT_ZTAB_AW+1:2];
        mbt_reg_ztab_wdata <= mbt_pwdata[MBT_ZTAB_W-1:0];
      end
    end
  end

endmodule
