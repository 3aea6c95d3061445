// Proof harness of epoch control at two guests, with the chassis ingress pipeline and the
// tracker core replaced by a model of their timing
module nk_epoch_formal
  import nk_pkg::*;
#(
    localparam int unsigned GUESTS = 2,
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
    input logic start_guest,

    // cut sources
    input logic [GUESTS-1:0] cut_write,
    input logic timer_fire,
    input logic [GUESTS-1:0] timer_guests,
    input logic [TIME_W-1:0] timer,

    // tracker core and control
    input logic core_set,
    input logic core_set_guest,
    input logic core_set_parity,
    input logic core_discard,
    input logic core_discard_guest,
    input logic core_discard_parity,
    input logic [GUESTS-1:0] old_clear,
    input logic [GUESTS-1:0] work_idle,
    input logic [GUESTS-1:0] rec_busy,
    input logic [GUESTS-1:0] epoch_done
);

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Ingress pipeline. A beat taken at RX framing cycle 1 is in the translation input in the
  // next cycle and reaches the FP write STAGES cycles after it was taken. The first beat
  // carries its guest and the parity of every guest read in its cycle, later beats inherit
  // both. A tracked write raises its guest's pending count at the FP write of its first beat
  // and leaves a descriptor, or a drop if it turned bad, at the FP write of its last beat.
  typedef struct packed {
    logic valid;
    logic sop;
    logic eop;
    logic mwr;
    logic tracked;
    logic bad;
    logic guest;
    logic [GUESTS-1:0] parity;
  } beat_t;

  logic [MAX_GUESTS-1:0] parity;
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
          guest: start_guest,
          parity: parity[GUESTS-1:0]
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

  // Posted writes between RX framing and the FP write, as translation reports them: a write
  // of any guest marks every guest at that guest's parity in the write's snapshot.
  // own_in_flight keeps each guest's own writes apart for the cover statements.
  logic [MAX_GUESTS-1:0][1:0] pipe_busy;
  logic [GUESTS-1:0][1:0] in_flight;
  logic [GUESTS-1:0][1:0] own_in_flight;

  always_comb begin
    pipe_busy = '0;
    own_in_flight = '0;
    for (int k = 1; k <= STAGES; k++) begin
      if (stage[k].valid && stage[k].mwr) begin
        for (int g = 0; g < GUESTS; g++) pipe_busy[g][stage[k].parity[g]] = 1'b1;
        own_in_flight[stage[k].guest][stage[k].parity[stage[k].guest]] = 1'b1;
      end
    end
    for (int g = 0; g < GUESTS; g++) in_flight[g] = pipe_busy[g];
    if (beat_in.valid && beat_in.mwr) begin
      for (int g = 0; g < GUESTS; g++) in_flight[g][beat_in.parity[g]] = 1'b1;
      own_in_flight[beat_in.guest][beat_in.parity[beat_in.guest]] = 1'b1;
    end
  end

  // pending events at the FP write, at the write's own guest and parity
  beat_t fp;
  logic  fp_parity;
  logic  pend_inc;
  logic  pend_drop;
  logic  desc_valid;

  assign fp = stage[STAGES];
  assign fp_parity = fp.parity[fp.guest];
  assign pend_inc = fp.valid && fp.sop && fp.tracked;
  assign pend_drop = fp.valid && fp.eop && fp.tracked && fp.bad;
  assign desc_valid = fp.valid && fp.eop && fp.tracked && !fp.bad;

  // Tracker core: every descriptor later sets its page bit or is discarded, one of each at
  // most per cycle, in any order and after any delay, and reports its own guest and parity.
  logic [GUESTS-1:0][1:0][CORE_W-1:0] in_core;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_core <= '0;
    end else begin
      for (int g = 0; g < GUESTS; g++) begin
        for (int p = 0; p < 2; p++) begin
          in_core[g][p] <= in_core[g][p]
              + CORE_W'(desc_valid && fp.guest == 1'(g) && fp_parity == 1'(p))
              - CORE_W'(core_set && core_set_guest == 1'(g) && core_set_parity == 1'(p))
              - CORE_W'(core_discard && core_discard_guest == 1'(g)
                        && core_discard_parity == 1'(p));
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume_set_held : assume (!core_set || in_core[core_set_guest][core_set_parity] != '0);
      assume_discard_held :
      assume (!core_discard || in_core[core_discard_guest][core_discard_parity] >
          CORE_W'(core_set && core_set_guest == core_discard_guest
                  && core_set_parity == core_discard_parity));
      assume_core_room :
      assume (in_core[0][0] < CORE_W'(3) && in_core[0][1] < CORE_W'(3)
          && in_core[1][0] < CORE_W'(3) && in_core[1][1] < CORE_W'(3));
    end
  end

  // The log writer finishes a guest's epoch only after its drain has been reported done.
  logic [GUESTS-1:0] done_seen;

  always_ff @(posedge clk) begin
    for (int g = 0; g < GUESTS; g++) begin
      if (!rst_n || u_dut.cut[g]) begin
        done_seen[g] <= 1'b0;
      end else if (u_dut.drain_done[g]) begin
        done_seen[g] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) assume_done_after_drain : assume ((epoch_done & ~done_seen) == '0);
  end

  nk_epoch #(
      .GUESTS(GUESTS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cut_write(MAX_GUESTS'(cut_write)),
      .timer_fire(timer_fire),
      .timer_guests(MAX_GUESTS'(timer_guests)),
      .timer(timer),
      .pend_inc(pend_inc),
      .pend_inc_guest(GUEST_W'(fp.guest)),
      .pend_inc_parity(fp_parity),
      .pend_drop(pend_drop),
      .pend_drop_guest(GUEST_W'(fp.guest)),
      .pend_drop_parity(fp_parity),
      .bit_set(core_set),
      .bit_set_guest(GUEST_W'(core_set_guest)),
      .bit_set_parity(core_set_parity),
      .discard(core_discard),
      .discard_guest(GUEST_W'(core_discard_guest)),
      .discard_parity(core_discard_parity),
      .pipe_busy(pipe_busy),
      .old_clear(MAX_GUESTS'(old_clear)),
      .work_idle(MAX_GUESTS'(work_idle)),
      .rec_busy(MAX_GUESTS'(rec_busy)),
      .epoch_done(MAX_GUESTS'(epoch_done)),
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

  // Outstanding writes of each guest and parity: past the FP write of the first beat and not
  // yet counted out, either still arriving or waiting in the core.
  logic [GUESTS-1:0][1:0] arriving;
  logic [GUESTS-1:0][1:0][CORE_W:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arriving <= '0;
    end else if (fp.valid && fp.tracked) begin
      arriving[fp.guest][fp_parity] <= !fp.eop;
    end
  end

  always_comb begin
    for (int g = 0; g < GUESTS; g++) begin
      for (int p = 0; p < 2; p++) begin
        outstanding[g][p] = (CORE_W + 1)'(in_core[g][p]) + (CORE_W + 1)'(arriving[g][p]);
      end
    end
  end

  // parity as it was in the previous cycle, and whether that cycle cut
  logic rst_n_q;
  logic [GUESTS-1:0] parity_q;
  logic [GUESTS-1:0] cut_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    parity_q <= parity[GUESTS-1:0];
    cut_q <= u_dut.cut[GUESTS-1:0];
  end

  // Properties, per guest. Together they say that every write lands in exactly one epoch of
  // its own guest: it is counted in its own guest's pending count of the parity it took at
  // decode, that parity changes only with its own guest's cut, and that guest's drain of the
  // parity ends only after the write has left the pipeline and the core, and after every
  // posted write of any guest decoded before the cut has left the pipeline.

  logic [GUESTS-1:0][1:0] pending_up;
  logic [GUESTS-1:0][1:0][1:0] pending_down;

  always_comb begin
    for (int g = 0; g < GUESTS; g++) begin
      for (int p = 0; p < 2; p++) begin
        pending_up[g][p] = pend_inc && fp.guest == 1'(g) && fp_parity == 1'(p);
        pending_down[g][p] = 2'(pend_drop && fp.guest == 1'(g) && fp_parity == 1'(p)) +
            2'(core_set && core_set_guest == 1'(g) && core_set_parity == 1'(p)) +
            2'(core_discard && core_discard_guest == 1'(g) && core_discard_parity == 1'(p));
      end
    end
  end

  for (genvar g = 0; g < GUESTS; g++) begin : g_guest
    logic old_parity;

    assign old_parity = u_dut.old_parity[g];

    always_comb begin
      if (rst_n) begin
        pending_exact :
        assert (u_dut.pending[g][0] == 8'(outstanding[g][0])
            && u_dut.pending[g][1] == 8'(outstanding[g][1]));
        pending_no_underflow :
        assert (
            9'(pending_down[g][0]) <= 9'(u_dut.pending[g][0]) + 9'(pending_up[g][0]) &&
            9'(pending_down[g][1]) <= 9'(u_dut.pending[g][1]) + 9'(pending_up[g][1]));
        drain_done_when_clear :
        assert (!u_dut.drain_done[g]
            || (outstanding[g][old_parity] == '0 && !in_flight[g][old_parity]));
        new_writes_new_parity : assert (!u_dut.draining[g] || parity[g] != old_parity);
        parity_free_at_cut :
        assert (!u_dut.cut[g] || (outstanding[g][!parity[g]] == '0 && !in_flight[g][!parity[g]]));
      end
    end

    // a cut of the other guest never moves this guest's parity
    always_comb begin
      if (rst_n && rst_n_q) begin
        parity_moves_only_with_own_cut : assert (parity[g] == parity_q[g] || cut_q[g]);
      end
    end
  end

  // Reachability of the cases above

  logic old_parity0;

  assign old_parity0 = u_dut.old_parity[0];

  always_comb begin
    if (rst_n) begin
      cover_cut_with_write_in_flight : cover (u_dut.cut[0] && in_flight[0][parity[0]]);
      cover_done_after_pending : cover (u_dut.drain_done[0] && u_dut.closing_epoch[0] == 32'd1);
      cover_overrun : cover (u_dut.overrun[0]);
      cover_guests_drain_together : cover (u_dut.drain_done[0] && u_dut.drain_done[1]);
      cover_one_guest_cut_other_busy :
      cover (u_dut.cut[1] && !u_dut.cut[0] && own_in_flight[0][parity[0]]);
      cover_guest1_done : cover (u_dut.drain_done[1] && !u_dut.draining[0]);
      cover_drain_held_by_other_guest :
      cover (u_dut.draining[0] && u_dut.settle[0] == 2'd3 && outstanding[0][old_parity0] == '0 &&
             pipe_busy[0][old_parity0] && !own_in_flight[0][old_parity0]);
    end
  end

endmodule
