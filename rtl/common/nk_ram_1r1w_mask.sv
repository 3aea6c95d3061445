// One-read one-write RAM wrapper with a per-bit write mask, registered read. A read of the
// address written in the same cycle returns unknown data, so callers forward around it.
module nk_ram_1r1w_mask #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data,
    input logic [WIDTH-1:0] wr_mask,
    input logic rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

`ifdef SYNTHESIS
  // macro tiling
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = (DEPTH > 64) ? 128 : (DEPTH > 32) ? 64 : 32;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned TILED_WIDTH = COLUMNS * MACRO_WIDTH;

  if (WIDTH * DEPTH > MACRO_MIN_BITS) begin : g_macro
    logic [MACRO_ADDR_W-1:0] wr_offset;
    logic [MACRO_ADDR_W-1:0] rd_offset;
    logic [ROW_W-1:0] wr_row;
    logic [TILED_WIDTH-1:0] wr_data_tiled;
    logic [TILED_WIDTH-1:0] wr_mask_tiled;
    logic [TILED_WIDTH-1:0] row_data[2**ROW_W];

    assign wr_offset = MACRO_ADDR_W'(wr_addr);
    assign rd_offset = MACRO_ADDR_W'(rd_addr);
    assign wr_data_tiled = TILED_WIDTH'(wr_data);
    assign wr_mask_tiled = TILED_WIDTH'(wr_mask);

    // row select, registered with the read
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] rd_row;

      assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];

      always_ff @(posedge clk) begin
        if (rd_en) rd_row <= rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end

      for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : g_unused
        assign row_data[row] = '0;
      end

      assign rd_data = row_data[rd_row][WIDTH-1:0];
    end else begin : g_one_row
      assign wr_row = '0;
      assign row_data[1] = '0;
      assign rd_data = row_data[0][WIDTH-1:0];
    end

    // macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wr_en;
      assign row_wr_en = wr_en && (wr_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        localparam int unsigned LSB = column * MACRO_WIDTH;

        if (MACRO_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .ren_in(rd_en),
              .raddr_in(rd_offset),
              .rdata_out(row_data[row][LSB+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(row_wr_en),
              .waddr_in(wr_offset),
              .wdata_in(wr_data_tiled[LSB+:MACRO_WIDTH]),
              .wmask_in(wr_mask_tiled[LSB+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .ren_in(rd_en),
              .raddr_in(rd_offset),
              .rdata_out(row_data[row][LSB+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(row_wr_en),
              .waddr_in(wr_offset),
              .wdata_in(wr_data_tiled[LSB+:MACRO_WIDTH]),
              .wmask_in(wr_mask_tiled[LSB+:MACRO_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .ren_in(rd_en),
              .raddr_in(rd_offset),
              .rdata_out(row_data[row][LSB+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(row_wr_en),
              .waddr_in(wr_offset),
              .wdata_in(wr_data_tiled[LSB+:MACRO_WIDTH]),
              .wmask_in(wr_mask_tiled[LSB+:MACRO_WIDTH])
          );
        end
      end
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
    end
  end
`else

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
`ifndef SYNTHESIS
      if (wr_en && wr_addr == rd_addr) rd_data <= 'x;
`endif
    end
  end
`endif

endmodule
