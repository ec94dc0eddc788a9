// ============================================================================
// ecg_rr_free.sv : free trigger, states, history and set
// ============================================================================

// The record runs read the state, timer A and the set in use only in a
// record's sample cycle, so these parts are replaced by free outputs. The
// abstraction can only add behaviour. Outputs are left undriven, and the
// setundef pass of the .sby script makes each a free value in every cycle.
module mbt_ecg_trig (
    input  wire clk,
    input  wire rst_n,
    input  wire mbt_ecg_trigger,
    output wire mbt_ecg_edge
);
endmodule

module mbt_ecg_rr (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        mbt_reg_cfg_ecg_enable,
    input  wire [31:0] mbt_reg_cfg_ecg_refract,
    input  wire [31:0] mbt_reg_cfg_ecg_loss,
    input  wire        mbt_ecg_edge,
    input  wire        mbt_ecg_set_switch,
    input  wire [31:0] mbt_ecg_set_next_mean,
    input  wire [31:0] mbt_ecg_set_mean,
    input  wire [33:0] mbt_ecg_set_l1,
    input  wire [33:0] mbt_ecg_set_h1,
    input  wire [33:0] mbt_ecg_set_l2,
    input  wire [33:0] mbt_ecg_set_h2,
    output wire        mbt_ecg_hist_clear,
    output wire        mbt_ecg_hist_add,
    output wire [31:0] mbt_ecg_hist_value,
    output wire [31:0] mbt_ecg_timer_a,
    output wire [ 1:0] mbt_ecg_state,
    output wire [31:0] mbt_ecg_last_rr,
    output wire [31:0] mbt_ecg_r_count,
    output wire        mbt_ecg_r_accepted,
    output wire        mbt_ecg_edge_ignored,
    output wire        mbt_ecg_suspend,
    output wire        mbt_ecg_evt_valid,
    output wire [ 7:0] mbt_ecg_evt_code,
    output wire [31:0] mbt_ecg_evt_data
);
endmodule

module mbt_ecg_hist (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] mbt_reg_cfg_ecg_mcode,
    input  wire        mbt_ecg_hist_clear,
    input  wire        mbt_ecg_hist_add,
    input  wire [31:0] mbt_ecg_hist_value,
    output wire [ 3:0] mbt_ecg_hist_count,
    output wire [34:0] mbt_ecg_hist_sum,
    output wire        mbt_ecg_hist_start
);
endmodule

module mbt_ecg_set (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] mbt_reg_cfg_ecg_mcode,
    input  wire [16:0] mbt_reg_cfg_ecg_tol,
    input  wire        mbt_ecg_set_drop,
    input  wire        mbt_ecg_set_abort,
    input  wire        mbt_ecg_hist_start,
    input  wire [34:0] mbt_ecg_hist_sum,
    output wire        mbt_ecg_set_switch,
    output wire [31:0] mbt_ecg_set_next_mean,
    output wire        mbt_ecg_set_valid,
    output wire [31:0] mbt_ecg_set_mean,
    output wire [ 4:0] mbt_ecg_set_lead,
    output wire [31:0] mbt_ecg_set_recip,
    output wire [33:0] mbt_ecg_set_l1,
    output wire [33:0] mbt_ecg_set_h1,
    output wire [33:0] mbt_ecg_set_l2,
    output wire [33:0] mbt_ecg_set_h2
);
endmodule
