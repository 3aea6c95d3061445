// Ordering stamps of one queue's TLPs, in queue order. Each TLP keeps the write count of
// every queue it must wait for and a sticky flag per count that is set once that queue's
// registered read count reaches it, so a TLP that waits long behind credits never sees a
// counter wrap. With one lane the read counts move by at most one per cycle, equality
// compares find the moment, and the head entry is copied into registers so that its
// eligibility is a register. With two lanes up to two TLPs are pushed and popped per cycle,
// the counts move by up to two and a stamp counts as reached once the count is at or past it.
// There the flags leave out this cycle's step, which arrives late, and a registered correction
// for the four entries from the head adds it back.
module nk_egress_stamps
  import nk_pkg::*;
  import nk_egress_pkg::*;
#(
    parameter  int unsigned ENTRIES = 32,
    parameter  int unsigned SOURCES = 2,
    parameter  int unsigned LANES   = 1,
    localparam int unsigned CNT_W   = $clog2(LANES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] push,
    input count_t [LANES-1:0][SOURCES-1:0] push_stamp,
    input logic [CNT_W-1:0] pop,
    input count_t [SOURCES-1:0] rd_count,
    input logic [SOURCES-1:0][CNT_W-1:0] rd_step,
    output logic [LANES-1:0] head_reached
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);

  count_t [ENTRIES-1:0][SOURCES-1:0] stamp;
  logic [ENTRIES-1:0][SOURCES-1:0] reached;
  logic [IDX_W-1:0] wr_idx;
  logic [IDX_W-1:0] rd_idx;
  logic [LANES-1:0][IDX_W-1:0] push_idx;
  logic [IDX_W-1:0] push_total;

  // At or past the stamp after this cycle's step. The difference is formed from registers and
  // the late step only selects.
  function automatic logic at_or_past(input count_t count, input count_t stamp_value,
                                      input logic [CNT_W-1:0] step);
    count_t distance;
    distance = count - stamp_value;
    return !distance[STAMP_W-1] || (32'(step) >= 1 && distance == '1) ||
        (32'(step) == 2 && distance == count_t'(-2));
  endfunction

  function automatic logic met(input count_t count, input count_t stamp_value);
    return (LANES == 1) ? stamp_value == count : at_or_past(count, stamp_value, '0);
  endfunction

  always_comb begin
    push_total = '0;
    for (int l = 0; l < LANES; l++) begin
      push_idx[l] = wr_idx + push_total;
      push_total += IDX_W'(push[l]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_idx <= '0;
      rd_idx <= '0;
    end else begin
      wr_idx <= wr_idx + push_total;
      rd_idx <= rd_idx + IDX_W'(pop);
    end
  end

  // a stamp is reached when the read count meets it
  logic [ENTRIES-1:0][SOURCES-1:0] at_count;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int s = 0; s < SOURCES; s++) begin
        at_count[e][s] = met(rd_count[s], stamp[e][s]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int s = 0; s < SOURCES; s++) begin
        if (!rst_n) begin
          stamp[e][s]   <= '0;
          reached[e][s] <= 1'b0;
        end else begin
          // the later lane wins, though two pushes never share an entry
          logic pushed;
          pushed = 1'b0;
          for (int l = LANES - 1; l >= 0; l--) begin
            if (!pushed && push[l] && push_idx[l] == IDX_W'(e)) begin
              pushed = 1'b1;
              stamp[e][s]   <= push_stamp[l][s];
              reached[e][s] <= met(rd_count[s], push_stamp[l][s]);
            end
          end
          if (!pushed && at_count[e][s]) reached[e][s] <= 1'b1;
        end
      end
    end
  end

  count_t [SOURCES-1:0] head_stamp;
  logic [SOURCES-1:0] head_flag;
  logic head_ready;

  if (LANES == 1) begin : g_head_copy
    // Head copy. A pop moves it to the entry after the head, and a push into the entry that
    // will be the head is taken straight from the input. Each candidate is compared with the
    // read count and with one more, so the grants of this cycle only select.
    logic [IDX_W-1:0] rd_after;
    logic push_here;
    logic push_after;
    logic [SOURCES-1:0] head_at_count;
    count_t [SOURCES-1:0] rd_count_step;
    count_t [SOURCES-1:0] stay_stamp;
    count_t [SOURCES-1:0] after_stamp;
    logic [SOURCES-1:0] stay_flag;
    logic [SOURCES-1:0] after_flag;
    logic [SOURCES-1:0] stay_ready;
    logic [SOURCES-1:0] after_ready;

    assign rd_after   = rd_idx + 1'b1;
    assign push_here  = push[0] && wr_idx == rd_idx;
    assign push_after = push[0] && wr_idx == rd_after;

    always_comb begin
      for (int s = 0; s < SOURCES; s++) begin
        head_at_count[s] = head_stamp[s] == rd_count[s];
        rd_count_step[s] = rd_count[s] + 1'b1;
        stay_stamp[s] = push_here ? push_stamp[0][s] : head_stamp[s];
        stay_flag[s] = push_here ? push_stamp[0][s] == rd_count[s] :
            head_flag[s] || head_at_count[s];
        after_stamp[s] = push_after ? push_stamp[0][s] : stamp[rd_after][s];
        after_flag[s] = push_after ? push_stamp[0][s] == rd_count[s] :
            reached[rd_after][s] || at_count[rd_after][s];
        stay_ready[s] = stay_flag[s] ||
            (rd_step[s][0] ? stay_stamp[s] == rd_count_step[s] : stay_stamp[s] == rd_count[s]);
        after_ready[s] = after_flag[s] ||
            (rd_step[s][0] ? after_stamp[s] == rd_count_step[s] : after_stamp[s] == rd_count[s]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_stamp <= '0;
        head_flag  <= '0;
        head_ready <= 1'b1;
      end else if (pop[0]) begin
        head_stamp <= after_stamp;
        head_flag  <= after_flag;
        head_ready <= &after_ready;
      end else begin
        head_stamp <= stay_stamp;
        head_flag  <= stay_flag;
        head_ready <= &stay_ready;
      end
    end

    assign head_reached[0] = head_ready;

  end else begin : g_head_flags
    // the head copy belongs to the one-lane table
    assign head_stamp = '0;
    assign head_flag  = '0;
    assign head_ready = 1'b0;

    /* verilator lint_off UNUSEDSIGNAL */
    /* slang lint_off unused-but-set-variable */
    logic unused_copy;
    assign unused_copy = (^head_stamp) ^ (^head_flag) ^ head_ready;
    /* slang lint_on unused-but-set-variable */
    /* verilator lint_on UNUSEDSIGNAL */

    // Head correction. A pop moves the head by at most LANES, so the heads of the next cycle
    // lie among the 2 * LANES entries from rd_idx. For those we register whether the count
    // after this cycle's step reaches the stamp, taking the stamp from the push where the
    // entry is written now, and the registered pop picks the two that became the heads.
    localparam int unsigned NEAR = 2 * LANES;
    localparam int unsigned NEAR_W = $clog2(NEAR);

    logic [NEAR-1:0][SOURCES-1:0] near_met;
    logic [NEAR-1:0][SOURCES-1:0] step_met;
    logic [CNT_W-1:0] last_pop;

    always_comb begin
      for (int k = 0; k < NEAR; k++) begin
        logic [IDX_W-1:0] entry;
        entry = rd_idx + IDX_W'(k);
        for (int s = 0; s < SOURCES; s++) begin
          near_met[k][s] = at_or_past(rd_count[s], stamp[entry][s], rd_step[s]);
          for (int l = 0; l < LANES; l++) begin
            if (push[l] && push_idx[l] == entry) begin
              near_met[k][s] = at_or_past(rd_count[s], push_stamp[l][s], rd_step[s]);
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        step_met <= '0;
        last_pop <= '0;
      end else begin
        step_met <= near_met;
        last_pop <= pop;
      end
    end

    always_comb begin
      for (int l = 0; l < LANES; l++) begin
        head_reached[l] = &(reached[rd_idx+IDX_W'(l)] | step_met[NEAR_W'(last_pop)+NEAR_W'(l)]);
      end
    end
  end

endmodule
