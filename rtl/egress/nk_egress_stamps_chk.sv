// Ordering stamp checks: with one lane the head copy and its registered eligibility match the
// head entry, with two lanes the heads match flags kept as the full step sets them
module nk_egress_stamps_chk
  import nk_egress_pkg::*;
#(
    parameter  int unsigned ENTRIES = 32,
    parameter  int unsigned SOURCES = 2,
    parameter  int unsigned LANES   = 1,
    localparam int unsigned IDX_W   = $clog2(ENTRIES),
    localparam int unsigned CNT_W   = $clog2(LANES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] push,
    input count_t [LANES-1:0][SOURCES-1:0] push_stamp,
    input logic [CNT_W-1:0] pop,
    input logic [SOURCES-1:0][CNT_W-1:0] rd_step,
    input logic [LANES-1:0] head_reached,
    input logic [IDX_W-1:0] wr_idx,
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

  end else begin : g_head_flags
    // Reference flags, set from the count after each cycle's step: a stamp is reached once
    // the count is at most half the range past it, or the step carries the count onto it.
    logic [ENTRIES-1:0][SOURCES-1:0] full_reached;
    logic [LANES-1:0] head_expected;

    function automatic logic step_reaches(input count_t count, input count_t stamp_value,
                                          input logic [CNT_W-1:0] step);
      count_t ahead;
      ahead = stamp_value - count;
      return $signed(count - stamp_value) >= 0 || (ahead != '0 && 32'(ahead) <= 32'(step));
    endfunction

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        full_reached <= '0;
      end else begin
        logic [IDX_W-1:0] slot;
        for (int e = 0; e < ENTRIES; e++) begin
          for (int s = 0; s < SOURCES; s++) begin
            full_reached[e][s] <= full_reached[e][s] ||
                step_reaches(rd_count[s], stamp[e][s], rd_step[s]);
          end
        end
        slot = wr_idx;
        for (int l = 0; l < LANES; l++) begin
          if (push[l]) begin
            for (int s = 0; s < SOURCES; s++) begin
              full_reached[slot][s] <= step_reaches(rd_count[s], push_stamp[l][s], rd_step[s]);
            end
            slot++;
          end
        end
      end
    end

    always_comb begin
      for (int l = 0; l < LANES; l++) head_expected[l] = &full_reached[rd_idx+IDX_W'(l)];
    end

    a_pop_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(pop) <= LANES)
    else $error("stamp table popped more entries than lanes");

    a_head_reached :
    assert property (@(posedge clk) disable iff (!rst_n) head_reached == head_expected)
    else $error("head eligibility differs from the stamp flags set by the full step");
  end

endmodule

bind nk_egress_stamps nk_egress_stamps_chk #(
    .ENTRIES(ENTRIES),
    .SOURCES(SOURCES),
    .LANES  (LANES)
) u_chk (.*);
