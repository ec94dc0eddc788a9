// ============================================================================
// mbt_tb_stats.sv : statistics trace, snapshot reader and cover points
// ============================================================================

package mbt_tb_stats_pkg;
  timeunit 1ns; timeprecision 1ps;

  import mbt_tb_pkg::*;

  localparam logic [15:0] STAT_ROTATIONS = 16'h0400;
  localparam logic [15:0] STAT_FIRST     = 16'h0404;
  localparam logic [15:0] STAT_LAST      = 16'h044C;
  localparam int          SET_TRIES      = 4;

  // --------------------------------------------------------------------------
  // Trace file shared by the port monitor and the reader
  // --------------------------------------------------------------------------
  class stats_log;
    static int fd = 0;
    static int straddles = 0;
    static int consistent = 0;

    static function void put(string text);
      if (fd != 0) $fdisplay(fd, "%s", text);
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Snapshot reader
  // --------------------------------------------------------------------------
  // Reads go through the shared APB requester, so they are serialized with
  // the accesses of the case script. The port monitor logs every read with
  // its decision cycle, and the check compares each with the model.
  class stats_reader;
    apb_agent apb;
    gen_agent gen;
    virtual mbt_apb_if vif;
    int gap = 0;
    logic [31:0] last_count = 0;

    function new(apb_agent apb, gen_agent gen);
      this.apb = apb;
      this.gen = gen;
      this.vif = apb.vif;
    endfunction

    task automatic read(logic [15:0] addr, output logic [31:0] data);
      bit err;
      apb.access(0, addr, 0, data, err);
    endtask

    // Rotation count first and last, every snapshot register in between
    task automatic read_set(output bit ok);
      logic [31:0] count_first, count_second, data;
      ok = 0;
      for (int attempt = 0; attempt < SET_TRIES && !ok; attempt++) begin
        read(STAT_ROTATIONS, count_first);
        for (logic [15:0] addr = STAT_FIRST; addr <= STAT_LAST; addr += 4) read(addr, data);
        read(STAT_ROTATIONS, count_second);
        if (count_first == count_second) begin
          ok = 1;
          last_count = count_second;
          stats_log::consistent++;
          stats_log::put($sformatf("G %0d", count_second));
        end else begin
          stats_log::straddles++;
          stats_log::put($sformatf("Y %0d %0d", count_first, count_second));
        end
      end
      if (!ok) tb_state::fail($sformatf("no consistent snapshot in %0d read sequences", SET_TRIES));
    endtask

    task automatic poll();
      logic [31:0] count;
      bit ok;
      forever begin
        @(posedge vif.clk);
        if (gap == 0) continue;
        repeat (gap) @(posedge vif.clk);
        if (gap == 0) continue;
        read(STAT_ROTATIONS, count);
        if (count != last_count) read_set(ok);
      end
    endtask

    task automatic wait_cycle(longint at);
      while (tb_state::cycle < at) @(posedge vif.clk);
    endtask

    task automatic wait_mark(int mark);
      while (tb_state::marks[mark] < 0) @(posedge vif.clk);
    endtask

    // Cycle of the close of the view marked LAST, calibrated on the view
    // marked CAL_LAST whose first frame byte is marked CAL_FIRST. The record
    // reaches the link two cycles before its first byte, and the close ends
    // the cycle after that.
    task automatic close_cycle(int cal_last, int cal_first, int last, output longint close);
      wait_mark(cal_first);
      wait_mark(last);
      close = tb_state::marks[last] + tb_state::marks[cal_first] - tb_state::marks[cal_last] - 1;
    endtask

    // A readback word for SEQ taken in cycle AT. An ack put in the queue at
    // the falling edge is offered from the next cycle and taken in the one
    // after it.
    task automatic ack_at(longint at, logic [15:0] seq);
      fork
        begin
          if (tb_state::cycle > at - 2)
            tb_state::fail($sformatf("ack for cycle %0d asked too late", at));
          wait_cycle(at - 2);
          @(negedge vif.clk);
          gen.inject(seq);
        end
      join_none
    endtask

    // An access started after the edge of cycle k is decided in cycle k + 2
    task automatic access_at(longint decision, bit write, logic [15:0] addr, logic [31:0] wdata);
      logic [31:0] data;
      bit err;
      if (tb_state::cycle > decision - 2)
        tb_state::fail($sformatf("access for cycle %0d asked too late", decision));
      wait_cycle(decision - 2);
      stats_log::put($sformatf("W %0d", decision));
      apb.access(write, addr, wdata, data, err);
    endtask

    // stat_poll GAP                      poll every GAP cycles, 0 stops
    // stat_set MARK OFFSET               read a set from OFFSET cycles after MARK
    // stat_probe CAL_LAST CAL_FIRST LAST DELTA ADDR
    //                                    one read decided DELTA cycles after
    //                                    the close of the view marked LAST
    // stat_ack_close CAL_LAST CAL_FIRST LAST DELTA SEQ
    //                                    a readback word taken DELTA cycles
    //                                    after that close (DELTA may be < 0)
    // stat_ack_at MARK OFFSET SEQ        a readback word taken OFFSET cycles
    //                                    after MARK
    // stat_write_at MARK OFFSET ADDR DATA
    //                                    a write decided OFFSET cycles after
    //                                    MARK
    // stat_final                         read a consistent set now
    task automatic command(string line);
      string cmd;
      int n, a, b, c, d;
      logic [15:0] addr;
      logic [31:0] data;
      longint close;
      bit ok;
      n = $sscanf(line, "%s", cmd);
      if (cmd == "stat_poll") begin
        n = $sscanf(line, "%s %d", cmd, gap);
      end else if (cmd == "stat_set") begin
        n = $sscanf(line, "%s %d %d", cmd, a, b);
        wait_mark(a);
        wait_cycle(tb_state::marks[a] + b);
        read_set(ok);
      end else if (cmd == "stat_probe") begin
        n = $sscanf(line, "%s %d %d %d %d %h", cmd, a, b, c, d, addr);
        close_cycle(a, b, c, close);
        if (tb_state::cycle > close + d - 2)
          tb_state::fail($sformatf("probe for cycle %0d asked too late", close + d));
        wait_cycle(close + d - 2);
        stats_log::put($sformatf("Q %0d %0d", close + d, d));
        read(addr, data);
      end else if (cmd == "stat_ack_close") begin
        int seq;
        n = $sscanf(line, "%s %d %d %d %d %d", cmd, a, b, c, d, seq);
        close_cycle(a, b, c, close);
        ack_at(close + d, 16'(seq));
      end else if (cmd == "stat_ack_at") begin
        int seq;
        n = $sscanf(line, "%s %d %d %d", cmd, a, b, seq);
        wait_mark(a);
        ack_at(tb_state::marks[a] + b, 16'(seq));
      end else if (cmd == "stat_write_at") begin
        n = $sscanf(line, "%s %d %d %h %h", cmd, a, b, addr, data);
        wait_mark(a);
        access_at(tb_state::marks[a] + b, 1, addr, data);
      end else if (cmd == "stat_final") begin
        read_set(ok);
      end else begin
        tb_state::fail($sformatf("unknown script command %s", cmd));
      end
    endtask
  endclass

endpackage

// ============================================================================
// Port monitor
// ============================================================================
module tb_stats_monitor (
    input logic        clk,
    input logic        rst_n,
    input logic        das_tvalid,
    input logic        das_tready,
    input logic        das_tlast,
    input logic        rb_tvalid,
    input logic        rb_tready,
    input logic [15:0] rb_tdata,
    input logic [15:0] rb_tuser,
    input logic        cmd_tvalid,
    input logic        cmd_tready,
    input logic [7:0]  cmd_tdata,
    input logic        safe,
    input logic        irq,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr
);
  timeunit 1ns; timeprecision 1ps;

  import mbt_tb_pkg::*;
  import mbt_tb_stats_pkg::*;

  localparam int RUNT_BEATS = 21;
  localparam int READY_GRACE = 2;
  localparam int FLG_ROT_START = 8;
  localparam int SET_READS = 19;

  string case_dir;
  logic [7:0] bytes[FRAME_BYTES];
  int count = 0;
  bit offered = 0;
  longint offered_at, first_at;
  longint last_end = -1;
  longint frame_free;
  int beats = 0;
  bit safe_q = 1;
  bit irq_q = 0;
  bit rst_q = 0;
  longint out_of_reset = 0;
  longint decided_at;
  longint out_at_decision;
  longint read_at[2] = '{-10, -10};
  logic [31:0] rotations_read = 0;
  int set_reads = 0;
  int rot_start_seq = -1;

  // pulses for the cover points
  logic read_after_reset = 0;
  logic read_at_close = 0;
  logic read_after_close = 0;
  logic straddle = 0;
  logic resend_after_close = 0;
  logic partial_read = 0;

  initial begin
    if (!$value$plusargs("case=%s", case_dir)) case_dir = ".";
    stats_log::fd = $fopen({case_dir, "/stats_trace.txt"}, "w");
  end

  // Each reset of the script ends with a release, the reset at time 0 included
  always @(posedge rst_n) stats_log::put("X");

  always @(posedge clk) begin
    logic [15:0] seq, flags;
    read_after_reset <= 0;
    read_at_close <= 0;
    read_after_close <= 0;
    straddle <= 0;
    resend_after_close <= 0;
    partial_read <= 0;
    out_of_reset = rst_n ? out_of_reset + 1 : 0;

    // command frames
    if (!rst_n) begin
      count = 0;
      offered = 0;
      last_end = -1;
      rot_start_seq = -1;
    end else begin
      if (cmd_tvalid && count == 0 && !offered) begin
        offered = 1;
        offered_at = tb_state::cycle;
        frame_free = last_end;
      end
      if (cmd_tvalid && cmd_tready) begin
        if (count == 0) first_at = tb_state::cycle;
        bytes[count] = cmd_tdata;
        count++;
        if (count == FRAME_BYTES) begin
          seq = {bytes[1], bytes[0]};
          flags = {bytes[3], bytes[2]};
          stats_log::put($sformatf("F %0d %0d %0d %0d %0d %0d", offered_at, first_at,
                                    tb_state::cycle, seq, flags, {bytes[9], bytes[8]}));
          if (!flags[FLG_RESEND] && flags[FLG_ROT_START]) begin
            rot_start_seq = int'(seq);
            // the close is exact when the link was free before the start
            if (frame_free < offered_at - 1) begin
              if (read_at[0] == offered_at - 1 || read_at[1] == offered_at - 1)
                read_at_close <= 1;
              if (read_at[0] == offered_at || read_at[1] == offered_at)
                read_after_close <= 1;
            end
          end
          if (flags[FLG_RESEND] && rot_start_seq >= 0 && int'(seq) == rot_start_seq - 1)
            resend_after_close <= 1;
          last_end = tb_state::cycle;
          count = 0;
          offered = 0;
        end
      end
    end

    // readback words, safe entries, short packets
    if (rst_n && rb_tvalid && rb_tready)
      stats_log::put($sformatf("A %0d %0d %0d", tb_state::cycle, rb_tuser, rb_tdata));
    if (rst_n && rst_q && safe && !safe_q) stats_log::put($sformatf("S %0d", tb_state::cycle));
    safe_q = safe;
    if (rst_n && irq !== irq_q) stats_log::put($sformatf("I %0d %0d", tb_state::cycle, irq));
    irq_q = rst_n ? irq : 1'b0;
    rst_q = rst_n;
    if (!rst_n) begin
      beats = 0;
    end else if (das_tvalid && das_tready) begin
      beats++;
      if (das_tlast) begin
        if (beats < RUNT_BEATS) stats_log::put($sformatf("T %0d %0d", tb_state::cycle, beats));
        beats = 0;
      end
    end

    // APB: CMD writes and statistics reads. A register access completes in
    // the cycle after its decision cycle, also when the decision waited for
    // the event buffer or for the end of reset.
    if (psel && penable && pready) begin
      decided_at = tb_state::cycle - 1;
      out_at_decision = out_of_reset - 1;
      if (pwrite && paddr == 16'h0004)
        stats_log::put($sformatf("C %0d %0d %0d", decided_at, pwdata, pslverr));
      if (!pwrite && paddr[15:8] == 8'h04) begin
        stats_log::put($sformatf("R %0d %04h %08h %0d", decided_at, paddr, prdata, pslverr));
        read_at[1] = read_at[0];
        read_at[0] = decided_at;
        if (out_at_decision == READY_GRACE + 1) read_after_reset <= 1;
        if (paddr == STAT_FIRST && prdata[1] && !pslverr) partial_read <= 1;
        if (paddr == STAT_ROTATIONS && !pslverr) begin
          if (set_reads == SET_READS && prdata != rotations_read) straddle <= 1;
          rotations_read = prdata;
          set_reads = 0;
        end else if (paddr >= STAT_FIRST && paddr <= STAT_LAST) begin
          set_reads++;
        end
      end
    end
  end

  final if (stats_log::fd != 0) $fclose(stats_log::fd);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_stat_read_after_reset :
  cover property (@(posedge clk) read_after_reset);
  c_stat_read_at_close :
  cover property (@(posedge clk) read_at_close);
  c_stat_read_after_close :
  cover property (@(posedge clk) read_after_close);
  c_stat_straddle :
  cover property (@(posedge clk) straddle);
  c_stat_resend_after_close :
  cover property (@(posedge clk) resend_after_close);
  c_stat_partial_read :
  cover property (@(posedge clk) partial_read);

endmodule
