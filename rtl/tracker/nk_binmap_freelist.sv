// Free bins in a FIFO of bin numbers, holding every bin after reset
module nk_binmap_freelist #(
    parameter int unsigned NUM_BINS = 256,
    localparam int unsigned BIN_W = (NUM_BINS > 1) ? $clog2(NUM_BINS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic pop,
    output logic [BIN_W-1:0] head,
    output logic empty,
    input logic push,
    input logic [BIN_W-1:0] push_bin
);

  logic [BIN_W-1:0] store[NUM_BINS];
  logic [BIN_W-1:0] wr_ptr;
  logic [BIN_W-1:0] rd_ptr;
  logic full;
  logic fills;

  function automatic logic [BIN_W-1:0] next_ptr(input logic [BIN_W-1:0] ptr);
    return (ptr == BIN_W'(NUM_BINS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pop comes late from T2, so there is no count: equal pointers mean full or empty, and
  // pop only selects the next full flag.
  assign fills = push && next_ptr(wr_ptr) == rd_ptr;

  // storage is reset too, to the bins in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BINS; b++) begin
        store[b] <= BIN_W'(b);
      end
      wr_ptr <= '0;
      rd_ptr <= '0;
      full   <= 1'b1;
    end else begin
      if (push) begin
        store[wr_ptr] <= push_bin;
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (pop) rd_ptr <= next_ptr(rd_ptr);
      full <= pop ? (full && push) : (full || fills);
    end
  end

  assign head  = store[rd_ptr];
  assign empty = (rd_ptr == wr_ptr) && !full;

endmodule
