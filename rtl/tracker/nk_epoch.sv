// Epoch control. A cut from the CUT register or the timer flips the parity at the end of the
// firing cycle and starts the drain of the old parity, unless the previous drain is still
// running, in which case the cut is refused as an overrun. We keep one pending count per
// parity and report the drain finished once the old half is empty, nothing of the old epoch
// is pending and the chassis ingress pipeline holds no TLP of it.
module nk_epoch
  import nk_pkg::*;
#(
    parameter int unsigned PEND_W = 8
) (
    input logic clk,
    input logic rst_n,

    // cut sources
    input logic cut_write,
    input logic timer_fire,
    input logic [TIME_W-1:0] timer,

    // pending writes
    input logic pend_inc,
    input logic pend_inc_parity,
    input logic pend_drop,
    input logic pend_drop_parity,
    input logic bit_set,
    input logic bit_set_parity,
    input logic discard,
    input logic discard_parity,
    input logic [1:0] pipe_busy,
    input logic [1:0][NUM_BINS-1:0] nonempty,

    // drain progress
    input logic drain_idle,
    input logic epoch_done,

    output logic parity,
    output logic [EPOCH_W-1:0] epoch,
    output logic draining,
    output logic old_parity,
    output logic [EPOCH_W-1:0] closing_epoch,
    output logic [TIME_W-1:0] cut_time,
    output logic pipe_clear,
    output logic drain_done,
    output logic overrun
);

  // ignore pipe_busy while a TLP decoded in the firing cycle may still be entering it
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  logic cut_fire;
  logic cut;
  logic [SETTLE_W-1:0] settle;
  logic [1:0][PEND_W-1:0] pending;
  logic old_empty;
  logic old_idle;

  assign cut_fire = cut_write || timer_fire;
  assign cut = cut_fire && !draining;
  assign parity = epoch[0];

  // epoch and cut
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch <= '0;
      draining <= 1'b0;
      old_parity <= 1'b0;
      closing_epoch <= '0;
      cut_time <= '0;
      overrun <= 1'b0;
    end else begin
      overrun <= cut_fire && draining;
      if (cut) begin
        epoch <= epoch + 1'b1;
        draining <= 1'b1;
        old_parity <= epoch[0];
        closing_epoch <= epoch;
        cut_time <= timer;
      end else if (epoch_done) begin
        draining <= 1'b0;
      end
    end
  end

  // pending counts
  for (genvar p = 0; p < 2; p++) begin : g_pending
    logic up;
    logic [1:0] down;

    assign up = pend_inc && (pend_inc_parity == p[0]);
    assign down = 2'(pend_drop && (pend_drop_parity == p[0]))
        + 2'(bit_set && (bit_set_parity == p[0]))
        + 2'(discard && (discard_parity == p[0]));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending[p] <= '0;
      end else begin
        pending[p] <= pending[p] + PEND_W'(up) - PEND_W'(down);
      end
    end
  end

  // drain conditions, each registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle <= '0;
      pipe_clear <= 1'b0;
      old_empty <= 1'b0;
      old_idle <= 1'b0;
      drain_done <= 1'b0;
    end else begin
      if (cut) begin
        settle <= '0;
      end else if (settle != SETTLE_W'(SETTLE_CYCLES)) begin
        settle <= settle + 1'b1;
      end
      pipe_clear <= draining && !cut && !epoch_done && (settle == SETTLE_W'(SETTLE_CYCLES))
          && !pipe_busy[old_parity];
      old_empty <= (nonempty[old_parity] == '0) && (pending[old_parity] == '0);
      old_idle <= drain_idle;
      drain_done <= draining && !epoch_done && pipe_clear && old_empty && old_idle;
    end
  end

endmodule
