// ============================================================================
// mbt_tb_if.sv : testbench interfaces of the top level
// ============================================================================

interface mbt_axis32_if (
    input logic clk
);
  logic        tvalid;
  logic        tready;
  logic [31:0] tdata;
  logic        tlast;
endinterface

interface mbt_rb_if (
    input logic clk
);
  logic        tvalid;
  logic        tready;
  logic [15:0] tdata;
  logic [15:0] tuser;
endinterface

interface mbt_cmd_if (
    input logic clk
);
  logic       tvalid;
  logic       tready;
  logic [7:0] tdata;
  logic       tlast;
  logic       safe;
  logic       irq;
endinterface

interface mbt_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

interface mbt_ecg_if (
    input logic clk
);
  logic trigger;
endinterface
