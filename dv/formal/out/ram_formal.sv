// =============================================================================
// ram_formal.sv : behavioural stand-in for the RAM wrapper
// =============================================================================

// Read with one cycle of latency. A read of the word written in the same
// cycle returns the old word, as the macro models do.
module dmd_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     ram_wr_en,
    input  logic [$clog2(DEPTH)-1:0] ram_wr_addr,
    input  logic [        WIDTH-1:0] ram_wr_data,
    input  logic                     ram_rd_en,
    input  logic [$clog2(DEPTH)-1:0] ram_rd_addr,
    output logic [        WIDTH-1:0] ram_rd_data
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk) begin
    if (ram_wr_en) begin
      mem_q[ram_wr_addr] <= ram_wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_rd_en) begin
      ram_rd_data <= mem_q[ram_rd_addr];
    end
  end

endmodule
