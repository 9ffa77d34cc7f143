// =============================================================================
// dmd_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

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

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int MACRO_MIN = 4096;

  // Macro geometry: 128x64, 64x64 or 32x46 tiles
  localparam int TILE_DEPTH = (DEPTH >= 128) ? 128 : (DEPTH >= 64) ? 64 : 32;
  localparam int TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
  localparam int TILE_AW = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_WIDTH = COLS * TILE_WIDTH;

  if (DEPTH * WIDTH <= MACRO_MIN) begin : g_flops

    // ---------------------------------------------------------------------------
    // Small arrays stay in flops
    // ---------------------------------------------------------------------------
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

  end else begin : g_macros

    // ---------------------------------------------------------------------------
    // Macro tiles
    // ---------------------------------------------------------------------------
    logic [PAD_WIDTH-1:0]                wr_data_pad;
    logic [     ROWS-1:0][PAD_WIDTH-1:0] row_rd_data;
    logic [    ROW_W-1:0]                rd_row_q;

    assign wr_data_pad = PAD_WIDTH'(ram_wr_data);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      if (ROWS > 1) begin : g_decode
        assign row_wr_en = ram_wr_en && (ram_wr_addr[ADDR_W-1:TILE_AW] == ROW_W'(row));
        assign row_rd_en = ram_rd_en && (ram_rd_addr[ADDR_W-1:TILE_AW] == ROW_W'(row));
      end else begin : g_single
        assign row_wr_en = ram_wr_en;
        assign row_rd_en = ram_rd_en;
      end

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (TILE_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (ram_rd_addr[TILE_AW-1:0]),
              .rdata_out(row_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (row_wr_en),
              .waddr_in (ram_wr_addr[TILE_AW-1:0]),
              .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else if (TILE_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (ram_rd_addr[TILE_AW-1:0]),
              .rdata_out(row_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (row_wr_en),
              .waddr_in (ram_wr_addr[TILE_AW-1:0]),
              .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (ram_rd_addr[TILE_AW-1:0]),
              .rdata_out(row_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (row_wr_en),
              .waddr_in (ram_wr_addr[TILE_AW-1:0]),
              .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end

    // Row select follows the macro read by one cycle
    if (ROWS > 1) begin : g_row_sel
      always_ff @(posedge clk) begin
        if (ram_rd_en) begin
          rd_row_q <= ram_rd_addr[ADDR_W-1:TILE_AW];
        end
      end
    end else begin : g_row_fixed
      assign rd_row_q = '0;
    end

    assign ram_rd_data = row_rd_data[rd_row_q][WIDTH-1:0];

  end

endmodule
