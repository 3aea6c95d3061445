// Drain assertions
module nk_drain_chk
  import nk_pkg::*;
#(
    parameter int unsigned RESULT_DEPTH = 4,
    parameter int unsigned CLEAR_DEPTH = 8,
    parameter int unsigned FREE_DEPTH = 4,
    localparam int unsigned BIN_W = $clog2(NUM_BINS),
    localparam int unsigned RESULT_CNT_W = $clog2(RESULT_DEPTH + 1),
    localparam int unsigned CLEAR_CNT_W = $clog2(CLEAR_DEPTH + 2),
    localparam int unsigned FREE_CNT_W = $clog2(FREE_DEPTH + CLEAR_DEPTH + 2)
) (
    input logic clk,
    input logic rst_n,
    input logic [MAX_GUESTS-1:0] draining,
    input logic [MAX_GUESTS-1:0] old_parity,
    input logic [NUM_BINS-1:0][GUEST_W-1:0] owner,
    input logic [1:0][NUM_BINS-1:0] nonempty,
    input logic [GUEST_W-1:0] pick_guest,
    input logic [TRK_KEY_W-1:0] rd_key,
    input logic [GUEST_W-1:0] rec_guest,
    input logic [GUEST_W-1:0] data_guest,
    input logic [MAX_GUESTS-1:0] old_clear,
    input logic [MAX_GUESTS-1:0] work_idle,
    input logic rd_valid,
    input logic rd_parity,
    input logic [BIN_W-1:0] rd_bin,
    input logic rd_data_valid,
    input logic inflight_empty,
    input logic clr_valid,
    input logic clr_ready,
    input logic [BIN_W-1:0] clr_bin,
    input logic clr_parity,
    input logic free_valid,
    input logic free_ready,
    input logic [BIN_W-1:0] free_bin,
    input logic free_fire,
    input logic free_done,
    input logic [FREE_CNT_W-1:0] frees_open,
    input logic rec_push,
    input logic rec_ready,
    input logic [2:0] rec_count,
    input logic rec_full,
    input logic [RESULT_CNT_W-1:0] outstanding,
    input logic [CLEAR_CNT_W-1:0] clear_count,
    input logic [NUM_BINS-1:0] busy,
    input logic idle
);

  a_read_credit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= RESULT_CNT_W'(RESULT_DEPTH));

  a_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> !inflight_empty);

  // a read is of a bin the guest owns, in the guest's old parity, while the guest drains
  a_read_old_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> draining[pick_guest] && rd_parity == old_parity[pick_guest] && busy[rd_bin] &&
      owner[rd_bin] == pick_guest);

  // records and clears go to the owner of the bin, whose key names it
  a_key_guest :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_data_valid |-> rd_key[TRK_KEY_W-1-:GUEST_W] == data_guest);

  a_clear_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      clr_valid |-> owner[clr_bin] == rec_guest && draining[rec_guest] &&
      clr_parity == old_parity[rec_guest]);

  // A guest with a flagged bin of its old parity is not clear, and one with work is not idle.
  // The flags are gathered in one block outside the generate loop, because Verilator gave
  // every loop instance the first instance's value of a variable set inside it.
  logic [MAX_GUESTS-1:0] flagged;

  always_comb begin
    flagged = '0;
    for (int g = 0; g < MAX_GUESTS; g++) begin
      for (int b = 0; b < NUM_BINS; b++) begin
        flagged[g] |= owner[b] == GUEST_W'(g) && nonempty[old_parity[g]][b];
      end
    end
  end

  for (genvar g = 0; g < MAX_GUESTS; g++) begin : g_guest
    a_old_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && $past(flagged[g]) |-> !old_clear[g]);

    a_work_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_valid && pick_guest == GUEST_W'(g) |-> !work_idle[g] ##1 !work_idle[g]);

    a_work_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        clr_valid && rec_guest == GUEST_W'(g) |-> !work_idle[g]);
  end

  a_clear_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && clr_valid && !clr_ready |=> clr_valid && clr_bin == $past(
      clr_bin
  ));

  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && free_valid && !free_ready |=> free_valid && free_bin == $past(
      free_bin
  ));

  a_clear_room :
  assert property (@(posedge clk) disable iff (!rst_n) clear_count <= CLEAR_CNT_W'(CLEAR_DEPTH));

  // Open frees never pass the depth that the count is sized for, and no free is done while
  // none is open. A count that wraps either way breaks one of the two at once.
  a_frees_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      frees_open <= FREE_CNT_W'(FREE_DEPTH + CLEAR_DEPTH + 1));

  a_frees_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_done && !free_fire |-> frees_open != '0);

  a_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> rec_ready);

  a_record_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_push |-> (rec_full ? rec_count == 3'd5 : rec_count <= 3'd4));

  a_idle_means_no_busy :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> busy == '0);

endmodule

bind nk_drain nk_drain_chk #(
    .RESULT_DEPTH(RESULT_DEPTH),
    .CLEAR_DEPTH (CLEAR_DEPTH),
    .FREE_DEPTH  (FREE_DEPTH)
) u_chk (.*);
