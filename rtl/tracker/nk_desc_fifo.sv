// Descriptor FIFO with a speculative read pointer. Lookups are issued from the speculative
// pointer and an entry leaves only when its lookup commits, so a squashed lookup is replayed
// by rewinding the pointer to the oldest entry.
module nk_desc_fifo #(
    parameter int unsigned WIDTH = 56,
    parameter int unsigned DEPTH = 32,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned FLIGHT_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [WIDTH-1:0] push_data,
    input logic issue,
    output logic issue_valid,
    output logic [WIDTH-1:0] issue_data,
    input logic commit,
    input logic rewind
);

  logic full;
  logic [CNT_W-1:0] count;
  logic [FLIGHT_W-1:0] spec_count;

  logic [WIDTH-1:0] store[DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] spec_ptr;
  logic accept;
  logic [CNT_W-1:0] count_up;
  logic [CNT_W-1:0] count_down;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign accept = push && !full;

  // count with and without a commit
  assign count_up = accept ? count + 1'b1 : count;
  assign count_down = accept ? count : count - 1'b1;

  // in-flight count up and down, floored at zero
  logic spec_idle;
  logic [FLIGHT_W-1:0] spec_up;
  logic [FLIGHT_W-1:0] spec_down;
  logic [FLIGHT_W-1:0] spec_count_next;

  assign spec_idle = (spec_count == '0);
  assign spec_up = spec_count + 1'b1;
  assign spec_down = spec_idle ? '0 : spec_count - 1'b1;

  // Commit, issue and rewind come late from T2, so they only select among pointers and
  // counts computed from the registers. The in-flight count is merged by AND-OR and loads
  // every cycle, which keeps the strobes out of an enable and a reset term of the register.
  assign spec_count_next = {FLIGHT_W{!rewind}} & (({FLIGHT_W{issue && !commit}} & spec_up) |
      ({FLIGHT_W{commit && !issue}} & spec_down) | ({FLIGHT_W{issue == commit}} & spec_count));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      spec_ptr <= '0;
      count <= '0;
      spec_count <= '0;
    end else begin
      if (accept) wr_ptr <= next_ptr(wr_ptr);
      if (commit) rd_ptr <= next_ptr(rd_ptr);
      count <= commit ? count_down : count_up;

      spec_count <= spec_count_next;

      // an entry committed without being in flight (discarded while parked) moves both
      if (rewind) spec_ptr <= rd_ptr;
      else if ((commit && spec_idle) || issue) spec_ptr <= next_ptr(spec_ptr);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) store[wr_ptr] <= push_data;
  end

  // at most three lookups are in flight, in T0 to T2
  assign issue_valid = (count != CNT_W'(spec_count));
  assign issue_data = store[spec_ptr];
  assign full = (count == CNT_W'(DEPTH));

endmodule
