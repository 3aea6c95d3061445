// Ordering stamp checks: with one lane the head copy and its registered eligibility match the
// head entry
module nk_egress_stamps_chk
  import nk_egress_pkg::*;
#(
    parameter  int unsigned ENTRIES = 32,
    parameter  int unsigned SOURCES = 2,
    parameter  int unsigned LANES   = 1,
    localparam int unsigned IDX_W   = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input count_t [ENTRIES-1:0][SOURCES-1:0] stamp,
    input logic [ENTRIES-1:0][SOURCES-1:0] reached,
    input logic [IDX_W-1:0] rd_idx,
    input count_t [SOURCES-1:0] rd_count,
    input count_t [SOURCES-1:0] head_stamp,
    input logic [SOURCES-1:0] head_flag,
    input logic head_ready
);

  if (LANES == 1) begin : g_head_copy
    logic [SOURCES-1:0] head_met;

    always_comb begin
      for (int s = 0; s < SOURCES; s++) begin
        head_met[s] = reached[rd_idx][s] || stamp[rd_idx][s] == rd_count[s];
      end
    end

    a_head_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_stamp == stamp[rd_idx] && head_flag == reached[rd_idx])
    else $error("stamp table head copy out of step with the head entry");

    a_head_ready :
    assert property (@(posedge clk) disable iff (!rst_n) head_ready == &head_met)
    else $error("registered head eligibility differs from the head entry's stamps");
  end

endmodule

bind nk_egress_stamps nk_egress_stamps_chk #(
    .ENTRIES(ENTRIES),
    .SOURCES(SOURCES),
    .LANES  (LANES)
) u_chk (.*);
