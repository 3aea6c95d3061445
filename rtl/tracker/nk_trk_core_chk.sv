// Assertions for nk_trk_core, with a shadow of the drain visits seen at its ports
module nk_trk_core_chk #(
    localparam int unsigned BINS = nk_pkg::NUM_BINS,
    localparam int unsigned BIN_W = $clog2(BINS),
    localparam int unsigned WORDS = nk_pkg::BITMAP_WORDS,
    localparam int unsigned READ_LATENCY = 3,
    localparam int unsigned FREE_LATENCY = 4,
    localparam int unsigned CLEARS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic desc_left,
    input logic bit_set,
    input logic discard,
    input logic init_done,
    input logic [1:0][BINS-1:0] nonempty,
    input logic rd_valid,
    input logic [BIN_W-1:0] rd_bin,
    input logic rd_data_valid,
    input logic [WORDS-1:0][63:0] rd_words,
    input logic clr_valid,
    input logic clr_ready,
    input logic [BIN_W-1:0] clr_bin,
    input logic clr_done,
    input logic free_valid,
    input logic free_ready,
    input logic [BIN_W-1:0] free_bin,
    input logic free_done,
    input logic free_taken
);

  // every descriptor leaves with exactly one outcome
  a_left_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) desc_left == (bit_set || discard))
  else $error("descriptor left without exactly one outcome");

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(bit_set && discard))
  else $error("bit set and discard in one cycle");

  a_init_rises_once :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("init done fell without a reset");

  // the drain waits for the initialization sweep
  a_drain_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid || free_valid |-> init_done)
  else $error("drain request before init done");

  // reads in flight, clears taken and not done, free requests in the pipeline
  logic [READ_LATENCY-1:0] read_valid;
  logic [READ_LATENCY-1:0][BIN_W-1:0] read_bin;
  logic [CLEARS-1:0][BIN_W-1:0] clear_bin;
  logic [$clog2(CLEARS+1)-1:0] clear_count;
  logic [FREE_LATENCY-1:0] free_pipe_valid;
  logic [FREE_LATENCY-1:0][BIN_W-1:0] free_pipe_bin;
  logic clear_take;

  assign clear_take = clr_valid && clr_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
      free_pipe_valid <= '0;
      clear_count <= '0;
    end else begin
      read_valid <= {read_valid[READ_LATENCY-2:0], rd_valid};
      free_pipe_valid <= {free_pipe_valid[FREE_LATENCY-2:0], free_valid && free_ready};
      clear_count <= clear_count + ($clog2(
          CLEARS + 1
      ))'(clear_take) - ($clog2(
          CLEARS + 1
      ))'(clr_done && clear_count != '0);
    end
    read_bin <= {read_bin[READ_LATENCY-2:0], rd_bin};
    free_pipe_bin <= {free_pipe_bin[FREE_LATENCY-2:0], free_bin};
    if (clr_done && clear_count != '0) begin
      for (int i = 0; i < CLEARS - 1; i++) clear_bin[i] <= clear_bin[i+1];
    end
    if (clear_take) begin
      clear_bin[int'(clear_count)-int'(clr_done&&clear_count!='0)] <= clr_bin;
    end
  end

  // A bin is in a drain visit from the cycle after its read until the cycle after its clear
  // is done, or after its data if the read found nothing. The free check of the cycle before
  // a push is what counts, so the blocked bins are kept one cycle.
  logic [BINS-1:0] visiting;
  logic [BINS-1:0] blocked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      visiting <= '0;
      blocked  <= '0;
    end else begin
      for (int b = 0; b < BINS; b++) begin
        logic closing;
        closing = (rd_data_valid && rd_words == '0 && read_bin[READ_LATENCY-1] == BIN_W'(b)) ||
            (clr_done && clear_count != '0 && clear_bin[0] == BIN_W'(b));
        visiting[b] <= (visiting[b] && !closing) || (rd_valid && rd_bin == BIN_W'(b));
      end
      blocked <= visiting | nonempty[0] | nonempty[1];
    end
  end

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid == read_valid[READ_LATENCY-1])
  else $error("read data not %0d cycles after its read", READ_LATENCY);

  a_clear_done :
  assert property (@(posedge clk) disable iff (!rst_n) clr_done |-> clear_count != '0)
  else $error("clear done with no clear taken");

  a_free_latency :
  assert property (@(posedge clk) disable iff (!rst_n) free_done == free_pipe_valid[FREE_LATENCY-1])
  else $error("free request not decided %0d cycles after it was taken", FREE_LATENCY);

  // a bin goes back on the free list only with both flags clear and no visit open
  a_free_idle_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_done && free_taken |-> !blocked[free_pipe_bin[FREE_LATENCY-1]])
  else $error("bin %0d freed with a flag set or a drain visit open", free_pipe_bin[FREE_LATENCY-1]);

endmodule

bind nk_trk_core nk_trk_core_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .desc_left(desc_left),
    .bit_set(trk.bit_set),
    .discard(trk.discard),
    .init_done(trk.init_done),
    .nonempty(trk.nonempty),
    .rd_valid(trk.rd_valid),
    .rd_bin(trk.rd_bin),
    .rd_data_valid(trk.rd_data_valid),
    .rd_words(trk.rd_words),
    .clr_valid(trk.clr_valid),
    .clr_ready(trk.clr_ready),
    .clr_bin(trk.clr_bin),
    .clr_done(trk.clr_done),
    .free_valid(trk.free_valid),
    .free_ready(trk.free_ready),
    .free_bin(trk.free_bin),
    .free_done(trk.free_done),
    .free_taken(trk.free_taken)
);
