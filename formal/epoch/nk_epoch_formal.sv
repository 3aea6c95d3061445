// Proof harness of epoch control, with the chassis ingress pipeline and the tracker core
// replaced by a model of their timing
module nk_epoch_formal
  import nk_pkg::*;
#(
    localparam int unsigned STAGES = 6,
    localparam int unsigned MAX_BEATS = 3,
    localparam int unsigned CORE_W = 3
) (
    input logic clk,

    // a TLP whose first beat is at RX framing cycle 1 in this cycle
    input logic start,
    input logic [1:0] start_beats,
    input logic start_mwr,
    input logic start_tracked,
    input logic start_bad,

    // cut sources
    input logic cut_write,
    input logic timer_fire,
    input logic [TIME_W-1:0] timer,

    // tracker core and control
    input logic core_set,
    input logic core_set_parity,
    input logic core_discard,
    input logic core_discard_parity,
    input logic [1:0][NUM_BINS-1:0] nonempty,
    input logic drain_idle,
    input logic epoch_done
);

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Ingress pipeline. A beat taken at RX framing cycle 1 is in the translation input in the
  // next cycle and reaches the FP write STAGES cycles after it was taken. The first beat
  // carries the parity read in its cycle, later beats inherit it. A tracked write raises its
  // pending count at the FP write of its first beat and leaves a descriptor, or a drop if it
  // turned bad, at the FP write of its last beat.
  typedef struct packed {
    logic valid;
    logic sop;
    logic eop;
    logic mwr;
    logic tracked;
    logic bad;
    logic parity;
  } beat_t;

  logic parity;
  logic [1:0] beats_left;
  beat_t current;
  beat_t beat_in;
  beat_t [STAGES:1] stage;

  always_comb begin
    beat_in = '0;
    if (start) begin
      beat_in = '{
          valid: 1'b1,
          sop: 1'b1,
          eop: start_beats == 2'd1,
          mwr: start_mwr,
          tracked: start_mwr && start_tracked,
          bad: start_mwr && start_tracked && start_bad && start_beats == 2'd1,
          parity: parity
      };
    end else if (beats_left != '0) begin
      beat_in = current;
      beat_in.sop = 1'b0;
      beat_in.eop = beats_left == 2'd1;
      beat_in.bad = current.tracked && start_bad && beats_left == 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left <= '0;
      stage <= '0;
    end else begin
      if (start) begin
        beats_left <= start_beats - 2'd1;
        current <= beat_in;
      end else if (beats_left != '0) begin
        beats_left <= beats_left - 2'd1;
      end
      stage <= {stage[STAGES-1:1], beat_in};
    end
  end

  // beats are back to back, one TLP at a time
  always_comb begin
    if (rst_n) begin
      assume_one_tlp_at_a_time : assume (!start || beats_left == '0);
      assume_beat_count : assume (!start || (start_beats != '0 && start_beats <= MAX_BEATS));
    end
  end

  // posted writes of each parity between RX framing and the FP write
  logic [1:0] pipe_busy;
  logic [1:0] in_flight;

  always_comb begin
    pipe_busy = '0;
    for (int k = 1; k <= STAGES; k++) begin
      if (stage[k].valid && stage[k].mwr) pipe_busy[stage[k].parity] = 1'b1;
    end
    in_flight = pipe_busy;
    if (beat_in.valid && beat_in.mwr) in_flight[beat_in.parity] = 1'b1;
  end

  // pending events at the FP write
  beat_t fp;
  logic  pend_inc;
  logic  pend_drop;
  logic  desc_valid;

  assign fp = stage[STAGES];
  assign pend_inc = fp.valid && fp.sop && fp.tracked;
  assign pend_drop = fp.valid && fp.eop && fp.tracked && fp.bad;
  assign desc_valid = fp.valid && fp.eop && fp.tracked && !fp.bad;

  // Tracker core: every descriptor later sets its page bit or is discarded, one of each at
  // most per cycle, in any order and after any delay.
  logic [1:0][CORE_W-1:0] in_core;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_core <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        in_core[p] <= in_core[p] + CORE_W'(desc_valid && fp.parity == 1'(p)) -
            CORE_W'(core_set && core_set_parity == 1'(p)) -
            CORE_W'(core_discard && core_discard_parity == 1'(p));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume_set_held : assume (!core_set || in_core[core_set_parity] != '0);
      assume_discard_held :
      assume (!core_discard || in_core[core_discard_parity] >
          CORE_W'(core_set && core_set_parity == core_discard_parity));
      assume_core_room : assume (in_core[0] < CORE_W'(3) && in_core[1] < CORE_W'(3));
    end
  end

  // The log writer finishes an epoch only after the drain has been reported done.
  logic done_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || u_dut.cut) begin
      done_seen <= 1'b0;
    end else if (u_dut.drain_done) begin
      done_seen <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) assume_done_after_drain : assume (!epoch_done || done_seen);
  end

  nk_epoch u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cut_write(cut_write),
      .timer_fire(timer_fire),
      .timer(timer),
      .pend_inc(pend_inc),
      .pend_inc_parity(fp.parity),
      .pend_drop(pend_drop),
      .pend_drop_parity(fp.parity),
      .bit_set(core_set),
      .bit_set_parity(core_set_parity),
      .discard(core_discard),
      .discard_parity(core_discard_parity),
      .pipe_busy(pipe_busy),
      .nonempty(nonempty),
      .drain_idle(drain_idle),
      .epoch_done(epoch_done),
      .parity(parity),
      .epoch(),
      .draining(),
      .old_parity(),
      .closing_epoch(),
      .cut_time(),
      .pipe_clear(),
      .drain_done(),
      .overrun()
  );

  // Outstanding writes of each parity: past the FP write of the first beat and not yet
  // counted out, either still arriving or waiting in the core.
  logic [1:0] arriving;
  logic [1:0][CORE_W:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arriving <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (fp.valid && fp.tracked && fp.parity == 1'(p)) begin
          arriving[p] <= !fp.eop;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++)
    outstanding[p] = (CORE_W + 1)'(in_core[p]) + (CORE_W + 1)'(arriving[p]);
  end

  // Properties

  logic [1:0] pending_up;
  logic [1:0][1:0] pending_down;
  logic old_parity;

  assign old_parity = u_dut.old_parity;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      pending_up[p] = pend_inc && fp.parity == 1'(p);
      pending_down[p] = 2'(pend_drop && fp.parity == 1'(p)) +
          2'(core_set && core_set_parity == 1'(p)) +
          2'(core_discard && core_discard_parity == 1'(p));
    end
  end

  always_comb begin
    if (rst_n) begin
      pending_exact :
      assert (u_dut.pending[0] == 8'(outstanding[0]) && u_dut.pending[1] == 8'(outstanding[1]));
      pending_no_underflow :
      assert (
          9'(pending_down[0]) <= 9'(u_dut.pending[0]) + 9'(pending_up[0]) &&
          9'(pending_down[1]) <= 9'(u_dut.pending[1]) + 9'(pending_up[1]));
      drain_done_when_clear :
      assert (!u_dut.drain_done || (outstanding[old_parity] == '0 && !in_flight[old_parity]));
      new_writes_new_parity : assert (!u_dut.draining || parity != old_parity);
      parity_free_at_cut :
      assert (!u_dut.cut || (outstanding[!parity] == '0 && !in_flight[!parity]));
    end
  end

  // Reachability of the cases above

  always_comb begin
    if (rst_n) begin
      cover_cut_with_write_in_flight : cover (u_dut.cut && in_flight[parity]);
      cover_done_after_pending : cover (u_dut.drain_done && u_dut.closing_epoch == 32'd1);
      cover_overrun : cover (u_dut.overrun);
    end
  end

endmodule
