// Epoch control of every guest. A cut of guest g flips its parity at the end of the firing
// cycle and starts the drain of its old parity, unless its previous drain is still running,
// in which case that guest alone refuses the cut as an overrun. Each guest keeps one pending
// count per parity and reports its drain finished once its old half is empty, nothing of its
// old epoch is pending or in the drain or log writer, and the chassis ingress pipeline holds
// no TLP of it. Pending events come one per lane, so a count can move by two each way.
module nk_epoch
  import nk_pkg::*;
#(
    parameter int unsigned GUESTS = MAX_GUESTS,
    parameter int unsigned PEND_W = 8,
    parameter int unsigned LANES  = 1
) (
    input logic clk,
    input logic rst_n,

    // cut sources: register cuts and own-enable clears, and the timer with its guest mask
    input logic [MAX_GUESTS-1:0] cut_write,
    input logic timer_fire,
    input logic [MAX_GUESTS-1:0] timer_guests,
    input logic [TIME_W-1:0] timer,

    // pending writes
    input logic [LANES-1:0] pend_inc,
    input logic [LANES-1:0][GUEST_W-1:0] pend_inc_guest,
    input logic [LANES-1:0] pend_inc_parity,
    input logic [LANES-1:0] pend_drop,
    input logic [LANES-1:0][GUEST_W-1:0] pend_drop_guest,
    input logic [LANES-1:0] pend_drop_parity,
    input logic bit_set,
    input logic [GUEST_W-1:0] bit_set_guest,
    input logic bit_set_parity,
    input logic discard,
    input logic [GUEST_W-1:0] discard_guest,
    input logic discard_parity,
    input logic [MAX_GUESTS-1:0][1:0] pipe_busy,

    // drain progress
    input logic [MAX_GUESTS-1:0] old_clear,
    input logic [MAX_GUESTS-1:0] work_idle,
    input logic [MAX_GUESTS-1:0] rec_busy,
    input logic [MAX_GUESTS-1:0] epoch_done,

    output logic [MAX_GUESTS-1:0] parity,
    output logic [MAX_GUESTS-1:0][EPOCH_W-1:0] epoch,
    output logic [MAX_GUESTS-1:0] draining,
    output logic [MAX_GUESTS-1:0] old_parity,
    output logic [MAX_GUESTS-1:0][EPOCH_W-1:0] closing_epoch,
    output logic [MAX_GUESTS-1:0][TIME_W-1:0] cut_time,
    output logic [MAX_GUESTS-1:0] pipe_clear,
    output logic [MAX_GUESTS-1:0] drain_done,
    output logic [MAX_GUESTS-1:0] overrun,
    // writes of the old parity still on their way to the bitmaps
    output logic [MAX_GUESTS-1:0] old_pending
);

  // ignore pipe_busy while a TLP decoded in the firing cycle may still be entering it
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  logic [MAX_GUESTS-1:0] cut_fire;
  logic [MAX_GUESTS-1:0] cut;
  logic [MAX_GUESTS-1:0][SETTLE_W-1:0] settle;
  logic [MAX_GUESTS-1:0][1:0][PEND_W-1:0] pending;
  logic [MAX_GUESTS-1:0] old_empty;
  logic [MAX_GUESTS-1:0] old_idle;

  for (genvar g = 0; g < MAX_GUESTS; g++) begin : g_guest
    if (g < GUESTS) begin : g_used
      assign cut_fire[g] = cut_write[g] || (timer_fire && timer_guests[g]);
      assign cut[g] = cut_fire[g] && !draining[g];
      assign parity[g] = epoch[g][0];

      // epoch and cut
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          epoch[g] <= '0;
          draining[g] <= 1'b0;
          old_parity[g] <= 1'b0;
          closing_epoch[g] <= '0;
          cut_time[g] <= '0;
          overrun[g] <= 1'b0;
        end else begin
          overrun[g] <= cut_fire[g] && draining[g];
          if (cut[g]) begin
            epoch[g] <= epoch[g] + 1'b1;
            draining[g] <= 1'b1;
            old_parity[g] <= epoch[g][0];
            closing_epoch[g] <= epoch[g];
            cut_time[g] <= timer;
          end else if (epoch_done[g]) begin
            draining[g] <= 1'b0;
          end
        end
      end

      // pending counts
      for (genvar p = 0; p < 2; p++) begin : g_pending
        logic [LANES-1:0] inc_here;
        logic [LANES-1:0] drop_here;
        logic [1:0] up;
        logic [2:0] down;

        for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
          assign inc_here[lane] = pend_inc[lane] && (pend_inc_guest[lane] == GUEST_W'(g))
              && (pend_inc_parity[lane] == p[0]);
          assign drop_here[lane] = pend_drop[lane] && (pend_drop_guest[lane] == GUEST_W'(g))
              && (pend_drop_parity[lane] == p[0]);
        end

        if (LANES == 1) begin : g_one_lane
          assign up = 2'(inc_here);
          assign down = 3'(drop_here)
              + 3'(bit_set && (bit_set_guest == GUEST_W'(g)) && (bit_set_parity == p[0]))
              + 3'(discard && (discard_guest == GUEST_W'(g)) && (discard_parity == p[0]));
        end else begin : g_two_lanes
          assign up = 2'(inc_here[0]) + 2'(inc_here[1]);
          assign down = 3'(drop_here[0]) + 3'(drop_here[1])
              + 3'(bit_set && (bit_set_guest == GUEST_W'(g)) && (bit_set_parity == p[0]))
              + 3'(discard && (discard_guest == GUEST_W'(g)) && (discard_parity == p[0]));
        end

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            pending[g][p] <= '0;
          end else begin
            pending[g][p] <= pending[g][p] + PEND_W'(up) - PEND_W'(down);
          end
        end
      end

      assign old_pending[g] = (pending[g][old_parity[g]] != '0);

      // drain conditions, each registered
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          settle[g] <= '0;
          pipe_clear[g] <= 1'b0;
          old_empty[g] <= 1'b0;
          old_idle[g] <= 1'b0;
          drain_done[g] <= 1'b0;
        end else begin
          if (cut[g]) begin
            settle[g] <= '0;
          end else if (settle[g] != SETTLE_W'(SETTLE_CYCLES)) begin
            settle[g] <= settle[g] + 1'b1;
          end
          pipe_clear[g] <= draining[g] && !cut[g] && !epoch_done[g]
              && (settle[g] == SETTLE_W'(SETTLE_CYCLES)) && !pipe_busy[g][old_parity[g]];
          old_empty[g] <= old_clear[g] && !old_pending[g];
          old_idle[g] <= work_idle[g] && !rec_busy[g];
          drain_done[g] <= draining[g] && !epoch_done[g] && pipe_clear[g] && old_empty[g]
              && old_idle[g];
        end
      end
    end else begin : g_unused
      assign cut_fire[g] = 1'b0;
      assign cut[g] = 1'b0;
      assign parity[g] = 1'b0;
      assign epoch[g] = '0;
      assign draining[g] = 1'b0;
      assign old_parity[g] = 1'b0;
      assign closing_epoch[g] = '0;
      assign cut_time[g] = '0;
      assign overrun[g] = 1'b0;
      assign pending[g] = '0;
      assign old_pending[g] = 1'b0;
      assign settle[g] = '0;
      assign pipe_clear[g] = 1'b0;
      assign old_empty[g] = 1'b0;
      assign old_idle[g] = 1'b0;
      assign drain_done[g] = 1'b0;
    end
  end

endmodule
