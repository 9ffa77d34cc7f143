// =============================================================================
// dmd_ram_1r1w_chk.sv : RAM wrapper port assertions
// =============================================================================

module dmd_ram_1r1w_chk #(
    parameter int DEPTH = 128
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ram_wr_en,
    input logic [$clog2(DEPTH)-1:0] ram_wr_addr,
    input logic                     ram_rd_en,
    input logic [$clog2(DEPTH)-1:0] ram_rd_addr
);

  // The macros leave a read of the word being written undefined, so no user
  // may read and write one address in one cycle, whatever the array is built
  // from.
  no_read_during_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_wr_en && ram_rd_en && (ram_rd_addr == ram_wr_addr)));

endmodule

bind dmd_ram_1r1w dmd_ram_1r1w_chk #(.DEPTH(DEPTH)) u_dmd_ram_1r1w_chk (.*);
