// Ordering stamps of one queue's TLPs, in queue order. Each TLP keeps the write count of
// every queue it must wait for and a sticky flag per count that is set once that queue's
// registered read count reaches it. Read counts move by at most one per cycle, so equality
// compares find the moment, and a TLP that waits long behind credits never sees a counter
// wrap. The head entry's stamps and flags are also held in registers of their own, loaded
// with the entry that heads the table in the next cycle, and its eligibility is registered
// from them and the next read counts, so it is eligible in the cycle in which the read count
// reaches its stamps and the grant sees only a register.
module nk_egress_stamps
  import nk_egress_pkg::*;
#(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned SOURCES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input count_t [SOURCES-1:0] push_stamp,
    input logic pop,
    input count_t [SOURCES-1:0] rd_count,
    input logic [SOURCES-1:0] rd_step,
    output logic head_reached
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);

  count_t [ENTRIES-1:0][SOURCES-1:0] stamp;
  logic [ENTRIES-1:0][SOURCES-1:0] reached;
  logic [IDX_W-1:0] wr_idx;
  logic [IDX_W-1:0] rd_idx;
  count_t [SOURCES-1:0] head_stamp;
  logic [SOURCES-1:0] head_flag;
  logic head_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_idx <= '0;
      rd_idx <= '0;
    end else begin
      if (push) wr_idx <= wr_idx + 1'b1;
      if (pop) rd_idx <= rd_idx + 1'b1;
    end
  end

  // a stamp is reached when the read count equals it
  logic [ENTRIES-1:0][SOURCES-1:0] at_count;
  logic [SOURCES-1:0] head_at_count;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int s = 0; s < SOURCES; s++) begin
        at_count[e][s] = stamp[e][s] == rd_count[s];
      end
    end
    for (int s = 0; s < SOURCES; s++) begin
      head_at_count[s] = head_stamp[s] == rd_count[s];
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int s = 0; s < SOURCES; s++) begin
        if (!rst_n) begin
          stamp[e][s]   <= '0;
          reached[e][s] <= 1'b0;
        end else if (push && wr_idx == IDX_W'(e)) begin
          stamp[e][s]   <= push_stamp[s];
          reached[e][s] <= push_stamp[s] == rd_count[s];
        end else if (at_count[e][s]) begin
          reached[e][s] <= 1'b1;
        end
      end
    end
  end

  // Head copy. A pop moves it to the entry after the head, and a push into the entry that
  // will be the head is taken straight from the input. Each candidate is compared with the
  // read count and with one more, so the grants of this cycle only select.
  logic [IDX_W-1:0] rd_after;
  logic push_here;
  logic push_after;
  count_t [SOURCES-1:0] rd_count_step;
  count_t [SOURCES-1:0] stay_stamp;
  count_t [SOURCES-1:0] after_stamp;
  logic [SOURCES-1:0] stay_flag;
  logic [SOURCES-1:0] after_flag;
  logic [SOURCES-1:0] stay_ready;
  logic [SOURCES-1:0] after_ready;

  assign rd_after = rd_idx + 1'b1;
  assign push_here = push && wr_idx == rd_idx;
  assign push_after = push && wr_idx == rd_after;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      rd_count_step[s] = rd_count[s] + 1'b1;
      stay_stamp[s] = push_here ? push_stamp[s] : head_stamp[s];
      stay_flag[s] = push_here ? push_stamp[s] == rd_count[s] : head_flag[s] || head_at_count[s];
      after_stamp[s] = push_after ? push_stamp[s] : stamp[rd_after][s];
      after_flag[s] = push_after ? push_stamp[s] == rd_count[s] :
          reached[rd_after][s] || at_count[rd_after][s];
      stay_ready[s] = stay_flag[s] ||
          (rd_step[s] ? stay_stamp[s] == rd_count_step[s] : stay_stamp[s] == rd_count[s]);
      after_ready[s] = after_flag[s] ||
          (rd_step[s] ? after_stamp[s] == rd_count_step[s] : after_stamp[s] == rd_count[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_stamp <= '0;
      head_flag  <= '0;
      head_ready <= 1'b1;
    end else if (pop) begin
      head_stamp <= after_stamp;
      head_flag  <= after_flag;
      head_ready <= &after_ready;
    end else begin
      head_stamp <= stay_stamp;
      head_flag  <= stay_flag;
      head_ready <= &stay_ready;
    end
  end

  assign head_reached = head_ready;

endmodule
