// =============================================================================
// dmd_tb_if.sv : testbench interfaces of the detector ports
// =============================================================================

interface dmd_sys_if (
    input logic clk
);
  logic rst_n;
  logic irq;
endinterface

interface dmd_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
endinterface

// Channel, vector and prior streams, each of its own widths
interface dmd_axis_if #(
    parameter int USER_W = dmd_pkg::VEC_USER_W,
    parameter int DATA_W = dmd_pkg::VEC_DATA_W
) (
    input logic clk
);
  logic              tvalid;
  logic              tready;
  logic [DATA_W-1:0] tdata;
  logic              tlast;
  logic [USER_W-1:0] tuser;
endinterface

interface dmd_rec_if (
    input logic clk
);
  import dmd_pkg::*;
  logic                  tvalid;
  logic                  tready;
  logic [REC_DATA_W-1:0] tdata;
  logic                  tlast;
  logic [REC_USER_W-1:0] tuser;
endinterface
