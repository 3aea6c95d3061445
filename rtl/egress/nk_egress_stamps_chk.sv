// Ordering stamp checks: the head copy matches the entry at the read index
module nk_egress_stamps_chk
  import nk_egress_pkg::*;
#(
    parameter  int unsigned ENTRIES = 32,
    parameter  int unsigned SOURCES = 2,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input count_t [ENTRIES-1:0][SOURCES-1:0] stamp,
    input logic [ENTRIES-1:0][SOURCES-1:0] reached,
    input logic [IDX_W-1:0] rd_idx,
    input count_t [SOURCES-1:0] head_stamp,
    input logic [SOURCES-1:0] head_flag
);

  a_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_stamp == stamp[rd_idx] && head_flag == reached[rd_idx])
  else $error("stamp table head copy out of step with the head entry");

endmodule

bind nk_egress_stamps nk_egress_stamps_chk #(
    .ENTRIES(ENTRIES),
    .SOURCES(SOURCES)
) u_chk (
    .*
);
