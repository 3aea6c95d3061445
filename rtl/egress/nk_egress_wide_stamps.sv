// Ordering stamps of one queue's TLPs in the x16 build, up to two pushes and two pops per
// cycle. Read counts move by up to two per cycle, so a stamp is reached when the read count
// is at or past it, and a sticky flag per entry keeps that once seen, so a TLP that waits long
// never sees a counter wrap. The flags are registered from the read counts of the next cycle,
// so the first two entries' readiness at the start of a beat is a register.
module nk_egress_wide_stamps
  import nk_pkg::*;
  import nk_egress_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned SOURCES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] push,
    input count_t [1:0][SOURCES-1:0] push_stamp,
    input logic [1:0] pop_count,
    input count_t [SOURCES-1:0] rd_count,
    input logic [SOURCES-1:0][1:0] rd_step,
    output logic [1:0] head_reached
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);

  count_t [ENTRIES-1:0][SOURCES-1:0] stamp;
  logic [ENTRIES-1:0][SOURCES-1:0] reached;
  logic [IDX_W-1:0] wr_idx;
  logic [IDX_W-1:0] rd_idx;

  // At or past the stamp after this cycle's step. The difference is formed from registers and
  // the late step only selects.
  function automatic logic at_or_past(input count_t count, input count_t stamp_value,
                                      input logic [1:0] step);
    count_t distance;
    distance = count - stamp_value;
    return !distance[STAMP_W-1] || (step >= 2'd1 && distance == '1) ||
        (step == 2'd2 && distance == count_t'(-2));
  endfunction

  logic [1:0][IDX_W-1:0] push_idx;

  assign push_idx[0] = wr_idx;
  assign push_idx[1] = push[0] ? wr_idx + 1'b1 : wr_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_idx <= '0;
      rd_idx <= '0;
    end else begin
      wr_idx <= wr_idx + IDX_W'(push[0]) + IDX_W'(push[1]);
      rd_idx <= rd_idx + IDX_W'(pop_count);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int s = 0; s < SOURCES; s++) begin
        if (!rst_n) begin
          stamp[e][s]   <= '0;
          reached[e][s] <= 1'b0;
        end else if (push[1] && push_idx[1] == IDX_W'(e)) begin
          stamp[e][s]   <= push_stamp[1][s];
          reached[e][s] <= at_or_past(rd_count[s], push_stamp[1][s], rd_step[s]);
        end else if (push[0] && push_idx[0] == IDX_W'(e)) begin
          stamp[e][s]   <= push_stamp[0][s];
          reached[e][s] <= at_or_past(rd_count[s], push_stamp[0][s], rd_step[s]);
        end else if (at_or_past(rd_count[s], stamp[e][s], rd_step[s])) begin
          reached[e][s] <= 1'b1;
        end
      end
    end
  end

  logic [IDX_W-1:0] second_idx;

  assign second_idx = rd_idx + 1'b1;
  assign head_reached[0] = &reached[rd_idx];
  assign head_reached[1] = &reached[second_idx];

endmodule
