// Simulation twins of the bin map proofs
module nk_binmap_formal_chk #(
    parameter  int unsigned NUM_BINS = 256,
    localparam int unsigned BIN_W    = (NUM_BINS > 1) ? $clog2(NUM_BINS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic fl_pop,
    input logic [BIN_W-1:0] fl_head,
    input logic fl_push,
    input logic [BIN_W-1:0] fl_push_bin,
    input logic [BIN_W-1:0] fl_rd_ptr,
    input logic [BIN_W-1:0] fl_wr_ptr,
    input logic fl_full,
    input logic t3_map_wr,
    input logic t3_wvalid,
    input logic t3_alloc,
    input logic t3_take,
    input logic [BIN_W-1:0] t3_bin
);

  // bins on the free list and slots that own a bin, from what enters and leaves each
  logic [NUM_BINS-1:0][1:0] copies;
  logic [NUM_BINS-1:0] listed;
  int unsigned owned_slots;
  logic [BIN_W:0] fl_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BINS; b++) copies[b] <= 2'd1;
      owned_slots <= 0;
    end else begin
      for (int b = 0; b < NUM_BINS; b++) begin
        copies[b] <= copies[b] - 2'(fl_pop && fl_head == BIN_W'(b)) +
            2'(fl_push && fl_push_bin == BIN_W'(b));
      end
      owned_slots <= owned_slots + 32'(t3_map_wr && t3_wvalid) - 32'(t3_map_wr && !t3_wvalid);
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BINS; b++) listed[b] = copies[b] != '0;
  end

  assign fl_count = fl_full ? (BIN_W + 1)'(NUM_BINS) : {1'b0, BIN_W'(fl_wr_ptr - fl_rd_ptr)};

  a_free_list_unique :
  assert property (@(posedge clk) disable iff (!rst_n) (copies & {NUM_BINS{2'b10}}) == '0);

  a_bin_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n) !t3_take || !listed[t3_bin]);

  a_free_list_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) !fl_full || fl_rd_ptr == fl_wr_ptr);

  a_bin_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done || 32'(fl_count) + owned_slots + 32'(t3_alloc) == NUM_BINS);

endmodule

bind nk_binmap nk_binmap_formal_chk #(
    .NUM_BINS(NUM_BINS)
) u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .fl_pop(fl_pop),
    .fl_head(fl_head),
    .fl_push(t3_take),
    .fl_push_bin(t3_bin),
    .fl_rd_ptr(u_freelist.rd_ptr),
    .fl_wr_ptr(u_freelist.wr_ptr),
    .fl_full(u_freelist.full),
    .t3_map_wr(t3_map_wr),
    .t3_wvalid(t3_wvalid),
    .t3_alloc(t3_alloc),
    .t3_take(t3_take),
    .t3_bin(t3_bin)
);
