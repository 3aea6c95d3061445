// Assertions for nk_desc_fifo
module nk_desc_fifo_chk #(
    parameter int unsigned WIDTH = 56,
    parameter int unsigned DEPTH = 32,
    parameter int unsigned LANES = 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned FLIGHT_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] push,
    input logic [LANES-1:0][WIDTH-1:0] push_data,
    input logic issue,
    input logic issue_valid,
    input logic [WIDTH-1:0] issue_data,
    input logic commit,
    input logic rewind,
    input logic full,
    input logic [CNT_W-1:0] count,
    input logic [FLIGHT_W-1:0] spec_count
);

  // the chassis never sends more descriptors than it holds header credits for
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push[0] |-> !full)
  else $error("descriptor FIFO overflow");

  if (LANES > 1) begin : g_two_lanes
    a_no_overflow_two :
    assert property (@(posedge clk) disable iff (!rst_n)
        push[1] |-> 32'(count) + 32'(push[0]) < DEPTH)
    else $error("descriptor FIFO overflow by the second push of a cycle");
  end

  a_issue_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issue_valid)
  else $error("issue with no descriptor waiting");

  a_commit_held :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> count != '0)
  else $error("commit from an empty FIFO");

  a_commit_or_rewind :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && rewind))
  else $error("commit and rewind in one cycle");

  a_spec_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) CNT_W'(spec_count) <= count)
  else $error("speculative pointer beyond the write pointer");

  a_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> spec_count != '1 || commit)
  else $error("more than three lookups in flight");

  a_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CNT_W'(DEPTH))
  else $error("FIFO count beyond its depth");

  // Order. A shadow queue takes the pushes of a cycle lane 0 first, and every issue must
  // read the entry that follows those in flight, so two pushes per cycle keep ingress order
  // through parks and replays.
  logic [WIDTH-1:0] shadow[$];
  logic [WIDTH-1:0] expected_issue;
  logic shadow_known;

  always_comb begin
    shadow_known   = 32'(spec_count) < shadow.size();
    expected_issue = shadow_known ? shadow[spec_count] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (commit && shadow.size() != 0) void'(shadow.pop_front());
      for (int lane = 0; lane < LANES; lane++) begin
        if (push[lane]) shadow.push_back(push_data[lane]);
      end
    end
  end

  a_shadow_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == shadow.size())
  else $error("FIFO count %0d, %0d descriptors pushed and not committed", count, shadow.size());

  a_issue_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> shadow_known && issue_data == expected_issue)
  else $error("lookup issued out of ingress order");

endmodule

bind nk_desc_fifo nk_desc_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .LANES(LANES)
) u_chk (.*);
