// Synchronous FIFO in flops with occupancy count
module nk_fifo #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [WIDTH-1:0] push_data,
    input logic pop,
    output logic [WIDTH-1:0] head,
    output logic empty,
    output logic full,
    output logic [CNT_W-1:0] count
);

  logic [WIDTH-1:0] store  [DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [DEPTH-1:0] rd_sel;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // the read side keeps a one-hot select, so the head is an AND-OR of the entries
  function automatic logic [DEPTH-1:0] next_sel(input logic [DEPTH-1:0] sel);
    logic [DEPTH-1:0] rotated;
    for (int i = 0; i < DEPTH; i++) rotated[i] = sel[(i+DEPTH-1)%DEPTH];
    return rotated;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_sel <= DEPTH'(1);
      count  <= '0;
    end else begin
      if (push) wr_ptr <= next_ptr(wr_ptr);
      if (pop) rd_sel <= next_sel(rd_sel);
      count <= count + CNT_W'(push) - CNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) store[wr_ptr] <= push_data;
  end

  always_comb begin
    head = '0;
    for (int i = 0; i < DEPTH; i++) head |= store[i] & {WIDTH{rd_sel[i]}};
  end

  assign empty = (count == '0);
  assign full  = (count == CNT_W'(DEPTH));

endmodule
