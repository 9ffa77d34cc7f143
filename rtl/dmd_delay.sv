// =============================================================================
// dmd_delay.sv : fixed delay line in flops or RAM
// =============================================================================

module dmd_delay
  import dmd_pkg::RAM_RD_LAT;
#(
    parameter int WIDTH         = 64,
    parameter int DEPTH         = 4,
    parameter int RAM_MIN_BITS  = 16000,
    parameter int RAM_MIN_DEPTH = 16
) (
    // verilator lint_off UNUSEDSIGNAL
    // A line of no delay is a wire, and only the RAM pointers are reset.
    input logic clk,
    input logic rst_n,
    // verilator lint_on UNUSEDSIGNAL

    input  logic [WIDTH-1:0] delay_in_data,
    output logic [WIDTH-1:0] delay_out_data
);

  // A macro holds at least 32 words, so a short line stays in flops. A line
  // in RAM must also be longer than the RAM read.
  localparam bit USE_RAM = (WIDTH * DEPTH > RAM_MIN_BITS) && (DEPTH >= RAM_MIN_DEPTH) &&
      (DEPTH > RAM_RD_LAT);
  localparam int ENTRIES = (DEPTH > 32) ? 1 << $clog2(DEPTH) : 32;

  if (DEPTH == 0) begin : g_wire

    assign delay_out_data = delay_in_data;

  end else if (!USE_RAM) begin : g_flops

    // -------------------------------------------------------------------------
    // Register chain
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] stage_q[DEPTH];

    always_ff @(posedge clk) begin
      stage_q[0] <= delay_in_data;
      for (int d = 1; d < DEPTH; d++) begin
        stage_q[d] <= stage_q[d-1];
      end
    end

    assign delay_out_data = stage_q[DEPTH-1];

  end else begin : g_ram

    // -------------------------------------------------------------------------
    // Circular buffer
    // -------------------------------------------------------------------------
    // The read is issued RAM_RD_LAT cycles before its data is due, so it
    // trails the write by DEPTH - RAM_RD_LAT entries and never meets the write
    // of the same cycle. Both pointers are registers of their own.
    localparam int ADDR_W = $clog2(ENTRIES);
    localparam logic [ADDR_W-1:0] READ_START = ADDR_W'(ENTRIES + RAM_RD_LAT - DEPTH);

    logic [ADDR_W-1:0] wr_addr_q;
    logic [ADDR_W-1:0] rd_addr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_addr_q <= '0;
        rd_addr_q <= READ_START;
      end else begin
        wr_addr_q <= wr_addr_q + 1'b1;
        rd_addr_q <= rd_addr_q + 1'b1;
      end
    end

    dmd_ram_1r1w #(
        .DEPTH(ENTRIES),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk        (clk),
        .rst_n      (rst_n),
        .ram_wr_en  (1'b1),
        .ram_wr_addr(wr_addr_q),
        .ram_wr_data(delay_in_data),
        .ram_rd_en  (1'b1),
        .ram_rd_addr(rd_addr_q),
        .ram_rd_data(delay_out_data)
    );

  end

endmodule
