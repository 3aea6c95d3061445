// Descriptor FIFO with a speculative read pointer. Lookups are issued from the speculative
// pointer and an entry leaves only when its lookup commits, so a squashed lookup is replayed
// by rewinding the pointer to the oldest entry. With two lanes it takes up to two entries a
// cycle, lane 0 first, and still issues and commits one.
module nk_desc_fifo #(
    parameter int unsigned WIDTH = 56,
    parameter int unsigned DEPTH = 32,
    parameter int unsigned LANES = 1,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned FLIGHT_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] push,
    input logic [LANES-1:0][WIDTH-1:0] push_data,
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
  logic [LANES-1:0] accept;
  logic [CNT_W-1:0] count_up;
  logic [CNT_W-1:0] count_down;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign accept[0] = push[0] && !full;

  // count with and without a commit, and the write pointer after the pushes
  logic [PTR_W-1:0] wr_ptr_next;

  if (LANES == 1) begin : g_one_lane
    assign count_up = accept ? count + 1'b1 : count;
    assign count_down = accept ? count : count - 1'b1;
    assign wr_ptr_next = next_ptr(wr_ptr);

    always_ff @(posedge clk) begin
      if (accept) store[wr_ptr] <= push_data;
    end
  end else begin : g_two_lanes
    // Lane 1 goes in behind lane 0, into lane 0's slot when lane 0 is idle. The counts and
    // pointers are picked from sums of the registers, so the second push adds no carry
    // chain behind the push strobes.
    logic [CNT_W-1:0] count_inc;
    logic [CNT_W-1:0] count_inc2;
    logic [CNT_W-1:0] count_dec;
    logic [PTR_W-1:0] wr_ptr_inc;
    logic [PTR_W-1:0] lane1_slot;

    assign accept[1] = push[1] && (push[0] ? count < CNT_W'(DEPTH - 1) : !full);
    assign count_inc = count + 1'b1;
    assign count_inc2 = count + CNT_W'(2);
    assign count_dec = count - 1'b1;
    assign count_up = (accept == 2'b11) ? count_inc2 : (accept != 2'b00) ? count_inc : count;
    assign count_down = (accept == 2'b11) ? count_inc : (accept != 2'b00) ? count : count_dec;

    assign wr_ptr_inc = next_ptr(wr_ptr);
    assign lane1_slot = accept[0] ? wr_ptr_inc : wr_ptr;
    assign wr_ptr_next = (accept == 2'b11) ? next_ptr(wr_ptr_inc) : wr_ptr_inc;

    always_ff @(posedge clk) begin
      if (accept[0]) store[wr_ptr] <= push_data[0];
      if (accept[1]) store[lane1_slot] <= push_data[1];
    end
  end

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
      if (accept != '0) wr_ptr <= wr_ptr_next;
      if (commit) rd_ptr <= next_ptr(rd_ptr);
      count <= commit ? count_down : count_up;

      spec_count <= spec_count_next;

      // an entry committed without being in flight (discarded while parked) moves both
      if (rewind) spec_ptr <= rd_ptr;
      else if ((commit && spec_idle) || issue) spec_ptr <= next_ptr(spec_ptr);
    end
  end

  // at most three lookups are in flight, in T0 to T2
  assign issue_valid = (count != CNT_W'(spec_count));
  assign issue_data = store[spec_ptr];
  assign full = (count == CNT_W'(DEPTH));

endmodule
