// One-read one-write RAM wrapper, registered read. A read of the address written in the same
// cycle returns unknown data, so callers forward around it.
module nk_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data,
    input logic rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

`ifdef SYNTHESIS
  // Arrays over 4,096 bits use the masked wrapper's macro tiling with every bit enabled.
  if (WIDTH * DEPTH > 4096) begin : g_macro
    nk_ram_1r1w_mask #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk(clk),
        .wr_en(wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .wr_mask('1),
        .rd_en(rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
    end
  end
`else

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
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
