// Assertions for nk_desc_fifo
module nk_desc_fifo_chk #(
    parameter int unsigned DEPTH = 32,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned FLIGHT_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic issue,
    input logic issue_valid,
    input logic commit,
    input logic rewind,
    input logic full,
    input logic [CNT_W-1:0] count,
    input logic [FLIGHT_W-1:0] spec_count
);

  // the chassis never sends more descriptors than it holds header credits for
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("descriptor FIFO overflow");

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

endmodule

bind nk_desc_fifo nk_desc_fifo_chk #(.DEPTH(DEPTH)) u_chk (.*);
