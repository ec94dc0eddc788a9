// ============================================================================
// ing_model.sv : ingest stream, record and CLOSE model
// ============================================================================

module ing_model (
    clk,
    rst_n,
    tok_valid,
    tok_kind,
    das_tvalid,
    das_tlast,
    enable,
    view_timeout,
    rec_valid,
    out_valid,
    out_kind,
    record_valid,
    packet_class,
    close_token,
    close_ahead,
    since_record,
    since_close,
    close_with_record,
    close_once,
    record_spaced,
    close_spaced,
    close_after_record
);

  `include "mbt_defs.vh"
  `include "mbt_ing_defs.vh"

  localparam STAGES     = MBT_ING_TOK_LAT - 2;
  localparam HELD_AT    = MBT_ING_TOK_LAT - 1;
  localparam RECORD_GAP = MBT_MIN_BEATS;
  localparam CLOSE_GAP  = 20;
  localparam SINCE_MAX  = 6'd63;

  input wire clk;
  input wire rst_n;
  input wire tok_valid;
  input wire [MBT_KIND_W-1:0] tok_kind;
  input wire das_tvalid;
  input wire das_tlast;
  input wire enable;
  input wire view_timeout;
  input wire rec_valid;
  output reg out_valid;
  output reg [MBT_KIND_W-1:0] out_kind;
  output reg record_valid;
  output reg [MBT_ING_CLS_W-1:0] packet_class;
  output wire close_token;
  output reg close_ahead;
  output reg [5:0] since_record;
  output reg [5:0] since_close;
  output wire close_with_record;
  output wire close_once;
  output wire record_spaced;
  output wire close_spaced;
  output wire close_after_record;

  // The record register below is the whole record latency, so the model
  // stops elaboration if the ingest constant says otherwise.
  generate
    if (MBT_ING_REC_LAT != 1) begin : g_record_latency
      $error("MBT_ING_REC_LAT is %0d, the ingest model holds 1", MBT_ING_REC_LAT);
    end
  endgenerate

  // ==========================================================================
  // Sample stream
  // ==========================================================================
  // A beat's token is formed in the beat's own cycle and passes the
  // correction stages. I0 and CLOSE then leave through the holding stage,
  // MBT_ING_TOK_LAT cycles after their token. A sample is held until the
  // next token comes out of correction, its right neighbour or the
  // trailer's CLOSE, and leaves one cycle less after that token. The last
  // sample of a view is thus on the stream MBT_ING_TOK_LAT cycles after its
  // beat when the trailer follows it. A runt's end token releases a held
  // sample and is not sent.
  reg     [    STAGES:1] token_valid;
  reg     [MBT_KIND_W-1:0] token_kind   [1:STAGES];
  reg                      held_valid;
  reg     [MBT_KIND_W-1:0] held_kind;
  reg     [           2:0] held_age;
  wire                     held_release = held_valid &&
                                          (held_kind != MBT_KIND_SAMPLE || token_valid[STAGES]);
  integer                  i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid <= {STAGES{1'b0}};
      held_valid  <= 1'b0;
      held_age    <= 3'd0;
      out_valid   <= 1'b0;
    end else begin
      token_valid[1] <= tok_valid;
      token_kind[1]  <= tok_kind;
      for (i = 2; i <= STAGES; i = i + 1) begin
        token_valid[i] <= token_valid[i-1];
        token_kind[i]  <= token_kind[i-1];
      end
      if (token_valid[STAGES]) begin
        held_valid <= 1'b1;
        held_kind  <= token_kind[STAGES];
        held_age   <= HELD_AT[2:0];
      end else if (held_release) begin
        held_valid <= 1'b0;
      end else if (held_age != 3'd7) begin
        held_age <= held_age + 1'b1;
      end
      out_valid <= held_release && (held_kind != MBT_ING_KIND_END);
      out_kind  <= held_kind;
    end
  end

  // ==========================================================================
  // Record
  // ==========================================================================
  // A packet that starts while enabled is a candidate. It ends with its
  // TLAST beat, or with a view timeout that cuts it, and is accepted with
  // at least MBT_MIN_BEATS beats (the beats before the cycle of a timeout).
  // Its record leaves in the cycle after the end.
  reg  [               4:0] packet_beats;
  wire                      cut = view_timeout && (packet_class == MBT_ING_CLS_CAND);
  wire [MBT_ING_CLS_W-1:0] class_now = (packet_class == MBT_ING_CLS_NONE) ?
      (enable ? MBT_ING_CLS_CAND : MBT_ING_CLS_SKIP) : packet_class;
  wire                      counted_beat = das_tvalid && !cut && (class_now == MBT_ING_CLS_CAND);
  wire                      packet_end = (counted_beat && das_tlast) || cut;
  wire [               5:0] end_beats = {1'b0, packet_beats} + (cut ? 6'd0 : 6'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_class <= MBT_ING_CLS_NONE;
      packet_beats <= 5'd0;
      record_valid <= 1'b0;
    end else begin
      record_valid <= packet_end && (end_beats >= MBT_MIN_BEATS);
      if (cut) packet_class <= (das_tvalid && das_tlast) ? MBT_ING_CLS_NONE : MBT_ING_CLS_CUT;
      else if (das_tvalid) packet_class <= das_tlast ? MBT_ING_CLS_NONE : class_now;
      if (packet_end) packet_beats <= 5'd0;
      else if (counted_beat && packet_beats != 5'd31) packet_beats <= packet_beats + 1'b1;
    end
  end

  // ==========================================================================
  // CLOSE rules
  // ==========================================================================
  // Each record has one CLOSE token, in its own cycle or after the previous
  // record. Records come at least 21 cycles apart, and a CLOSE token at
  // least 20 cycles after the previous token and the previous record. The
  // proof asserts each rule on the unit, and the contract assumes it.
  assign close_token = tok_valid && (tok_kind == MBT_KIND_CLOSE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_ahead  <= 1'b0;
      since_record <= SINCE_MAX;
      since_close  <= SINCE_MAX;
    end else begin
      close_ahead  <= (close_ahead || close_token) && !rec_valid;
      since_record <= rec_valid ? 6'd1 :
          (since_record == SINCE_MAX) ? SINCE_MAX : since_record + 1'b1;
      since_close  <= close_token ? 6'd1 :
          (since_close == SINCE_MAX) ? SINCE_MAX : since_close + 1'b1;
    end
  end

  assign close_with_record  = !rec_valid || close_ahead || close_token;
  assign close_once         = !close_token || !close_ahead;
  assign record_spaced      = !rec_valid || since_record >= RECORD_GAP;
  assign close_spaced       = !close_token || since_close >= CLOSE_GAP;
  assign close_after_record = !close_token || since_record >= CLOSE_GAP;

endmodule
