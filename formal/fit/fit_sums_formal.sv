// ============================================================================
// fit_sums_formal.sv : proof harness, exact window sums
// ============================================================================

module fit_sums_formal #(
    parameter CHECK = 0
) (
    input wire        clk,
    input wire        rst_n,
    input wire        cfg_load,
    input wire [ 8:0] lookahead,
    input wire        in_valid,
    input wire [19:0] in_angle,
    input wire [15:0] in_metric,
    input wire        in_pred_only
);

  localparam DEPTH = 16;
  localparam AW = 4;
  localparam WINDOW = 8;
  localparam SPACING = 5;
  localparam SUM_LAT = 7;
  localparam WRITE_AT = 5;
  localparam LEAVE_AT = 2;
  localparam ENTRY_W = 37;

  localparam CHECK_COUNT = 0;  // the count is asserted in every task
  localparam CHECK_METRIC = 1;
  localparam CHECK_LEAVE = 2;
  localparam CHECK_ALL = 3;

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg         first_cycle = 1'b1;
  reg  [15:0] seq;
  reg  [ 3:0] since_input;
  wire        sum_valid;
  wire        in_flight;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) assume (!rst_n);
    if (in_valid) assume (since_input >= SPACING);
    if (cfg_load) assume (!in_flight && !sum_valid);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_input <= SPACING;
    end else begin
      if (in_valid) begin
        since_input <= 4'd1;
      end else if (since_input < SPACING) begin
        since_input <= since_input + 4'd1;
      end
    end
  end

  // consecutive sequence numbers from an arbitrary start
  always @(posedge clk) begin
    if (in_valid) begin
      seq <= seq + 16'd1;
    end
  end

  // ==========================================================================
  // Unit
  // ==========================================================================
  wire        [12:0] sum_n;
  wire signed [27:0] sum_c;
  wire signed [27:0] sum_s;
  wire signed [41:0] sum_cc;
  wire signed [41:0] sum_ss;
  wire signed [41:0] sum_cs;
  wire signed [29:0] sum_p;
  wire signed [42:0] sum_pc;
  wire signed [42:0] sum_ps;
  wire        [11:0] sum_window;
  wire               sum_full;
  wire        [36:0] ring_rdata;
  wire               rd_leave;
  wire               rd_opp;
  wire               rd_recent;
  wire               rd_older;
  wire               opp_allowed;
  wire               corr_allowed;

  mbt_fit_sums #(
      .OPPOSITE_ON(1),
      .RING_DEPTH (DEPTH),
      .RING_AW    (AW)
  ) u_sums (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mbt_reg_cfg_load     (cfg_load),
      .mbt_reg_cfg_lookahead(lookahead),
      .mbt_reg_drv_window   (WINDOW[11:0]),
      .mbt_fit_in_valid     (in_valid),
      .mbt_fit_in_seq       (seq),
      .mbt_fit_in_angle     (in_angle),
      .mbt_fit_in_metric    (in_metric),
      .mbt_fit_in_pred_only (in_pred_only),
      .mbt_fit_sum_valid    (sum_valid),
      .mbt_fit_sum_n        (sum_n),
      .mbt_fit_sum_c        (sum_c),
      .mbt_fit_sum_s        (sum_s),
      .mbt_fit_sum_cc       (sum_cc),
      .mbt_fit_sum_ss       (sum_ss),
      .mbt_fit_sum_cs       (sum_cs),
      .mbt_fit_sum_p        (sum_p),
      .mbt_fit_sum_pc       (sum_pc),
      .mbt_fit_sum_ps       (sum_ps),
      .mbt_fit_sum_window   (sum_window),
      .mbt_fit_sum_full     (sum_full),
      .mbt_fit_ring_rdata   (ring_rdata),
      .mbt_fit_rd_leave     (rd_leave),
      .mbt_fit_rd_opp       (rd_opp),
      .mbt_fit_rd_recent    (rd_recent),
      .mbt_fit_rd_older     (rd_older),
      .mbt_fit_opp_allowed  (opp_allowed),
      .mbt_fit_corr_allowed (corr_allowed)
  );

  // ==========================================================================
  // Record pipeline of the harness
  // ==========================================================================
  reg     [        4:0] views;
  reg     [        3:0] window;
  reg     [        4:0] rec_views;
  reg     [        3:0] rec_window;
  reg     [  SUM_LAT:1] live_pipe;
  reg     [     AW-1:0] slot_pipe  [ 1:SUM_LAT];
  reg     [        4:0] views_pipe [ 1:SUM_LAT];
  reg     [        3:0] window_pipe[ 1:SUM_LAT];
  reg     [ENTRY_W-1:0] entry_pipe [1:WRITE_AT];
  integer               stage;

  // views saturates at WINDOW + 1, which is all the window rule needs
  always @(*) begin
    rec_window = cfg_load ? WINDOW[3:0] : window;
    rec_views  = (cfg_load ? 5'd0 : views) + (((views == WINDOW + 1) && !cfg_load) ? 5'd0 : 5'd1);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      views     <= 5'd0;
      window    <= 4'd0;
      live_pipe <= {SUM_LAT{1'b0}};
    end else begin
      if (cfg_load) begin
        window <= WINDOW[3:0];
        views  <= 5'd0;
      end
      if (in_valid) begin
        views <= rec_views;
      end
      live_pipe <= {live_pipe[SUM_LAT-1:1], in_valid};
    end
  end

  // a record is in flight until the cycle its sums are valid
  assign in_flight = (live_pipe[SUM_LAT-1:1] != {(SUM_LAT - 1) {1'b0}});

  always @(*) begin
    if (rst_n) begin
      assert (u_sums.mbt_fit_valid_s1 == live_pipe[1]);
      assert (u_sums.mbt_fit_valid_s2 == live_pipe[2]);
      assert (u_sums.mbt_fit_valid_s3 == live_pipe[3]);
      assert (u_sums.mbt_fit_valid_s4 == live_pipe[4]);
      assert (u_sums.mbt_fit_valid_s5 == live_pipe[5]);
      assert (u_sums.mbt_fit_done_pipe == live_pipe[SUM_LAT:4]);
      assert (sum_valid == live_pipe[SUM_LAT]);
    end
  end

  // Records in flight agree with the state they entered with. A load never
  // meets a record in flight, so the window is the same for all of them.
  integer newer;
  integer older;
  reg     seen_newer;

  always @(*) begin
    seen_newer = 1'b0;
    newer = 0;
    for (older = 1; older <= SUM_LAT; older = older + 1) begin
      if (rst_n && live_pipe[older]) begin
        assert (window_pipe[older] == window);
        if (!seen_newer) begin
          assert (views_pipe[older] == views);
          assert (slot_pipe[older] == seq[AW-1:0] - 1'b1);
        end else begin
          assert (slot_pipe[newer] == slot_pipe[older] + 1'b1);
          assert (views_pipe[newer] == ((views_pipe[older] == WINDOW + 1) ? views_pipe[older] :
                                        views_pipe[older] + 5'd1));
        end
        seen_newer = 1'b1;
        newer = older;
      end
    end
  end

  always @(posedge clk) begin
    slot_pipe[1]   <= seq[AW-1:0];
    views_pipe[1]  <= rec_views;
    window_pipe[1] <= rec_window;
    entry_pipe[1]  <= {!in_pred_only, in_angle, in_metric};
    for (stage = 2; stage <= SUM_LAT; stage = stage + 1) begin
      slot_pipe[stage]   <= slot_pipe[stage-1];
      views_pipe[stage]  <= views_pipe[stage-1];
      window_pipe[stage] <= window_pipe[stage-1];
    end
    for (stage = 2; stage <= WRITE_AT; stage = stage + 1) begin
      entry_pipe[stage] <= entry_pipe[stage-1];
    end
  end

  // ==========================================================================
  // Stored entries
  // ==========================================================================
  // The harness keeps its own copy of every entry written since reset, on
  // the cycle the unit writes its ring.
  reg                   shadow_written[0:DEPTH-1];
  reg     [ENTRY_W-1:0] shadow        [0:DEPTH-1];
  integer               slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        shadow_written[slot] <= 1'b0;
      end
    end else if (live_pipe[WRITE_AT]) begin
      shadow_written[slot_pipe[WRITE_AT]] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && live_pipe[WRITE_AT]) begin
      shadow[slot_pipe[WRITE_AT]] <= entry_pipe[WRITE_AT];
    end
  end

  // the ring holds what the harness stored
  always @(*) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (shadow_written[slot]) begin
        assert (u_sums.u_ring.g_model.mem[slot] == shadow[slot]);
      end
    end
  end

  // views and window agree, and every entry of the window was written
  always @(*) begin
    if (rst_n) begin
      assert ((window == 4'd0) || (window == WINDOW));
      for (slot = 0; slot < WINDOW; slot = slot + 1) begin
        if ((slot < window) && (slot < views) && ((slot != 0) || (live_pipe[WRITE_AT:1] == {WRITE_AT{1'b0}}))) begin
          assert (shadow_written[seq[AW-1:0]-1'b1-slot[AW-1:0]]);
        end
      end
      assert (window == u_sums.mbt_fit_sum_window[3:0]);
      assert (u_sums.mbt_fit_sum_window[11:4] == 8'd0);
      assert ((views <= WINDOW) ? (u_sums.mbt_fit_views == {8'd0, views}) :
              (u_sums.mbt_fit_views > WINDOW));
      assert (views <= WINDOW + 1);
    end
  end

  // ==========================================================================
  // Window sums
  // ==========================================================================
  // ref_* is the sum over the window of the record whose sums are valid, or
  // of the last record when none is in flight.
  reg     [AW-1:0] last_slot;
  reg     [   4:0] last_views;
  reg     [   3:0] last_window;
  reg     [  12:0] ref_n;
  reg     [  29:0] ref_p;
  reg     [AW-1:0] ref_slot;
  integer          i;

  always @(*) begin
    if (sum_valid) begin
      last_slot   = slot_pipe[SUM_LAT];
      last_views  = views_pipe[SUM_LAT];
      last_window = window_pipe[SUM_LAT];
    end else begin
      last_slot   = seq[AW-1:0] - 1'b1;
      last_views  = views;
      last_window = window;
    end
    ref_n = 13'd0;
    ref_p = 30'd0;
    for (i = 0; i < WINDOW; i = i + 1) begin
      ref_slot = last_slot - i[AW-1:0];
      if ((i < last_window) && (i < last_views) && shadow[ref_slot][ENTRY_W-1]) begin
        ref_n = ref_n + 13'd1;
        ref_p = ref_p + {14'd0, shadow[ref_slot][15:0]};
      end
    end
  end

  always @(*) begin
    if (rst_n && (sum_valid || !in_flight)) begin
      assert (sum_n <= WINDOW);
      assert (sum_n == ref_n);
      if (CHECK == CHECK_METRIC || CHECK == CHECK_ALL) begin
        assert (sum_p == $signed(ref_p));
      end
    end
  end

  // ==========================================================================
  // New and leaving entries through the shared terms path
  // ==========================================================================
  // The entry that leaves enters mbt_sincos and the term tags with the angle,
  // metric and valid bit it was stored with, so its terms are those it added.
  wire [AW-1:0] leave_slot;
  wire          leave_trusted;

  assign leave_slot = slot_pipe[LEAVE_AT] - WINDOW[AW-1:0];
  assign leave_trusted = (views_pipe[LEAVE_AT] > window_pipe[LEAVE_AT]) && (window_pipe[LEAVE_AT] != 4'd0);

  // The new entry enters the same path with the record's own fields.
  always @(*) begin
    if (rst_n && live_pipe[1] && (CHECK == CHECK_LEAVE || CHECK == CHECK_ALL)) begin
      assert (u_sums.mbt_fit_trig_in_valid);
      assert (u_sums.mbt_fit_trig_in_angle == entry_pipe[1][35:16]);
      assert (u_sums.mbt_fit_trig_in_tag == {entry_pipe[1][ENTRY_W-1] && (window_pipe[1] != 4'd0),
                                             1'b0, entry_pipe[1][15:0]});
    end
  end

  always @(*) begin
    if (rst_n && live_pipe[LEAVE_AT] && leave_trusted &&
        (CHECK == CHECK_LEAVE || CHECK == CHECK_ALL)) begin
      assert (shadow_written[leave_slot]);
      assert (u_sums.mbt_fit_trig_in_valid);
      assert (u_sums.mbt_fit_trig_in_angle == shadow[leave_slot][35:16]);
      assert (u_sums.mbt_fit_trig_in_tag == {shadow[leave_slot][ENTRY_W-1], 1'b1, shadow[leave_slot][15:0]});
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // A full window that has crossed the end of the ring, with a valid entry
  // leaving and an invalid one inside.
  always @(*) begin
    if (rst_n) begin
      cover (sum_valid && (views_pipe[SUM_LAT] > WINDOW) && (slot_pipe[SUM_LAT] == 4'd2) &&
             (sum_n == WINDOW - 1));
    end
  end

endmodule
