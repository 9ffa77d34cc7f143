// =============================================================================
// dmd_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module dmd_ram_1r1w
  import dmd_pkg::RAM_RD_LAT;
#(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     rst_n,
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

  // Port copy groups: up to eight rows of one column, or up to eight
  // columns of fewer rows
  localparam int GROUP_MACROS = 8;
  localparam int BLOCK_ROWS = (ROWS < GROUP_MACROS) ? ROWS : GROUP_MACROS;
  localparam int BLOCKS = (ROWS + BLOCK_ROWS - 1) / BLOCK_ROWS;
  localparam int GROUP_COLS = GROUP_MACROS / BLOCK_ROWS;
  localparam int GROUPS = (COLS + GROUP_COLS - 1) / GROUP_COLS;

  // Port copy, macro read and registered row select
  localparam int MACRO_RD_LAT = 3;

  if (DEPTH * WIDTH <= MACRO_MIN) begin : g_flops

    // -------------------------------------------------------------------------
    // Small arrays stay in flops
    // -------------------------------------------------------------------------
    logic [     WIDTH-1:0] mem_q      [     DEPTH];
    logic [RAM_RD_LAT-1:1] rd_valid_q;
    logic [     WIDTH-1:0] rd_data_q  [RAM_RD_LAT];

    always_ff @(posedge clk) begin
      if (ram_wr_en) begin
        mem_q[ram_wr_addr] <= ram_wr_data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_valid_q <= '0;
      end else begin
        rd_valid_q[1] <= ram_rd_en;
        for (int d = 2; d < RAM_RD_LAT; d++) begin
          rd_valid_q[d] <= rd_valid_q[d-1];
        end
      end
    end

    // Padded to the macro latency so that every shape reads alike
    always_ff @(posedge clk) begin
      if (ram_rd_en) begin
        rd_data_q[0] <= mem_q[ram_rd_addr];
      end
      for (int d = 1; d < RAM_RD_LAT; d++) begin
        if (rd_valid_q[d]) begin
          rd_data_q[d] <= rd_data_q[d-1];
        end
      end
    end

    assign ram_rd_data = rd_data_q[RAM_RD_LAT-1];

  end else begin : g_macros

    if (RAM_RD_LAT != MACRO_RD_LAT) begin : g_latency_check
      $error("dmd_ram_1r1w: RAM_RD_LAT must be %0d", MACRO_RD_LAT);
    end

    // -------------------------------------------------------------------------
    // Port copies
    // -------------------------------------------------------------------------
    // One copy per group of macros, so no register drives every macro. The
    // copies share their inputs, and keep stops synthesis from merging them.
    (* keep *)logic [BLOCKS-1:0][   GROUPS-1:0]             rd_en_q;
    (* keep *)logic [BLOCKS-1:0][   GROUPS-1:0][ADDR_W-1:0] rd_addr_q;
    (* keep *)logic [BLOCKS-1:0][   GROUPS-1:0]             wr_en_q;
    (* keep *)logic [BLOCKS-1:0][   GROUPS-1:0][ADDR_W-1:0] wr_addr_q;
    (* keep *)logic [BLOCKS-1:0][PAD_WIDTH-1:0]             wr_data_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_en_q <= '0;
        wr_en_q <= '0;
      end else begin
        rd_en_q <= {(BLOCKS * GROUPS) {ram_rd_en}};
        wr_en_q <= {(BLOCKS * GROUPS) {ram_wr_en}};
      end
    end

    always_ff @(posedge clk) begin
      for (int block = 0; block < BLOCKS; block++) begin
        for (int group = 0; group < GROUPS; group++) begin
          if (ram_rd_en) begin
            rd_addr_q[block][group] <= ram_rd_addr;
          end
          if (ram_wr_en) begin
            wr_addr_q[block][group] <= ram_wr_addr;
          end
        end
        if (ram_wr_en) begin
          wr_data_q[block] <= PAD_WIDTH'(ram_wr_data);
        end
      end
    end

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    logic [ROWS-1:0][PAD_WIDTH-1:0] row_rd_data;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        localparam int BLOCK = row / BLOCK_ROWS;
        localparam int GROUP = col / GROUP_COLS;

        logic               macro_rd_en;
        logic               macro_wr_en;
        logic [TILE_AW-1:0] macro_rd_addr;
        logic [TILE_AW-1:0] macro_wr_addr;

        if (ROWS > 1) begin : g_decode
          assign macro_rd_en = rd_en_q[BLOCK][GROUP] &&
              (rd_addr_q[BLOCK][GROUP][ADDR_W-1:TILE_AW] == ROW_W'(row));
          assign macro_wr_en = wr_en_q[BLOCK][GROUP] &&
              (wr_addr_q[BLOCK][GROUP][ADDR_W-1:TILE_AW] == ROW_W'(row));
        end else begin : g_single
          assign macro_rd_en = rd_en_q[BLOCK][GROUP];
          assign macro_wr_en = wr_en_q[BLOCK][GROUP];
        end

        assign macro_rd_addr = rd_addr_q[BLOCK][GROUP][TILE_AW-1:0];
        assign macro_wr_addr = wr_addr_q[BLOCK][GROUP][TILE_AW-1:0];

        if (TILE_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (macro_rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (macro_wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_q[BLOCK][col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else if (TILE_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (macro_rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (macro_wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_q[BLOCK][col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (macro_rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (macro_wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_q[BLOCK][col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end

    // -------------------------------------------------------------------------
    // Registered row select
    // -------------------------------------------------------------------------
    // The row and enable follow the macro read in one copy per column group,
    // taken from the group's first block.
    (* keep *)logic [GROUPS-1:0] sel_en_q;
    logic [ WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sel_en_q <= '0;
      end else begin
        sel_en_q <= rd_en_q[0];
      end
    end

    if (ROWS > 1) begin : g_sel
      (* keep *) logic [GROUPS-1:0][ROW_W-1:0] sel_row_q;

      always_ff @(posedge clk) begin
        for (int group = 0; group < GROUPS; group++) begin
          if (rd_en_q[0][group]) begin
            sel_row_q[group] <= rd_addr_q[0][group][ADDR_W-1:TILE_AW];
          end
        end
      end
    end

    // The pad bits of the last column are not registered
    for (genvar col = 0; col < COLS; col++) begin : g_out
      localparam int GROUP = col / GROUP_COLS;
      localparam int LSB = col * TILE_WIDTH;
      localparam int BITS = (WIDTH - LSB < TILE_WIDTH) ? WIDTH - LSB : TILE_WIDTH;

      logic [BITS-1:0] column_rd_data;

      if (ROWS > 1) begin : g_select
        assign column_rd_data = row_rd_data[g_sel.sel_row_q[GROUP]][LSB+:BITS];
      end else begin : g_direct
        assign column_rd_data = row_rd_data[0][LSB+:BITS];
      end

      always_ff @(posedge clk) begin
        if (sel_en_q[GROUP]) begin
          rd_data_q[LSB+:BITS] <= column_rd_data;
        end
      end
    end

    assign ram_rd_data = rd_data_q;

  end

endmodule
