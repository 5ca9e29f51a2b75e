// Testbench-side bundles of the top-level ports

interface utm_axis_if #(
    parameter int UserWidth = 23
) (
    input logic clk
);
  logic                 tvalid;
  logic                 tready;
  logic [        127:0] tdata;
  logic [         15:0] tkeep;
  logic                 tlast;
  logic [UserWidth-1:0] tuser;
endinterface

interface utm_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

interface utm_ctrl_if (
    input logic clk
);
  logic        rst_n;
  logic [ 7:0] pause_tx;
  logic [ 7:0] pause_rx;
  logic        irq;
  longint      cycle;
endinterface
