// LP queue: the bridge's own posted writes. With LP_RAM set it merges record TLPs from
// lp_log and one-beat MSI-X messages from lp_msg at TLP boundaries into a RAM queue, the two
// kinds taking turns while both wait. Without LP_RAM it holds only one-beat messages in flops.
// With one lane a TLP may be granted once its last beat is in, or a cycle later when that beat
// went into the RAM, so that every beat reaches TX in the cycle after the one before it. With
// two lanes the queue holds halves, and the start test of the two-lane queues decides when the
// TLP can follow back to back.
module nk_egress_lp
  import nk_pkg::*;
  import nk_egress_pkg::*;
#(
    parameter bit LP_RAM = 1'b1,
    parameter int unsigned LANES = 1,
    localparam int unsigned CNT_W = $clog2(LANES + 1)
) (
    input logic clk,
    input logic rst_n,
    nk_qwr_if.dst lp_log,
    input logic log_request,
    nk_qwr_if.dst lp_msg,
    input logic [CNT_W-1:0] pop,
    output logic [LANES-1:0] head_valid,
    output beat_t [LANES-1:0] head,
    // [position][output half], two lanes only
    output logic [LANES-1:0][LANES-1:0] can_start,
    output logic head_complete,
    output logic wr_sop,
    output logic [$clog2(LP_TLPS+1)-1:0] complete_tlps
);

  if (LP_RAM) begin : g_ram
    localparam int unsigned COUNT_W = $clog2(LP_BEATS + 3);
    localparam int unsigned HEADS = (LANES == 1) ? 1 : 2 * LANES;

    logic [COUNT_W-1:0] beats;
    logic [$clog2(LP_TLPS + 1)-1:0] tlps;
    count_t done_count;
    count_t read_count;
    logic log_busy;
    logic beat_room;
    logic tlp_room;
    logic msg_take;
    logic log_take;
    logic last_take;
    logic stored;
    logic stored_done;
    beat_t wr_beat;
    logic [HEADS-1:0] queue_valid;
    beat_t [HEADS-1:0] queue_head;
    logic [$clog2(3*LANES+1)-1:0] held;
    logic bypass_only;
    logic room_after_push;

    assign beat_room = beats < COUNT_W'(LP_BEATS);
    assign tlp_room  = tlps < $bits(tlps)'(LP_TLPS);

    // Merge at TLP boundaries. Where a record and a message both wait, LP takes the kind it did
    // not take at the last such boundary, a message first after reset. The log writer holds
    // its completion record's valid low until lp_log.ready is high, so the turns read
    // log_request, which is high for every beat that waits.
    logic message_turn;
    logic both_wait;

    assign both_wait = !log_busy && log_request && lp_msg.valid[0];
    assign lp_msg.ready = !log_busy && beat_room && tlp_room && (message_turn || !log_request);
    assign lp_log.ready = beat_room &&
        (log_busy || (tlp_room && (!lp_msg.valid[0] || !message_turn)));
    assign msg_take = lp_msg.valid[0] && lp_msg.ready;
    assign log_take = lp_log.valid[0] && lp_log.ready;
    assign last_take = msg_take || (log_take && lp_log.eop[0]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        log_busy <= 1'b0;
        message_turn <= 1'b1;
      end else begin
        if (log_take) log_busy <= !lp_log.eop[0];
        if (both_wait && (msg_take || log_take)) message_turn <= !msg_take;
      end
    end

    always_comb begin
      wr_beat = '0;
      if (msg_take) begin
        wr_beat.sop = 1'b1;
        wr_beat.eop = 1'b1;
        wr_beat.tracked = 1'b1;
        wr_beat.bad = lp_msg.bad[0];
        wr_beat.need = data_credits(lp_msg.payload_dw[0]);
        wr_beat.dw_count = lp_msg.dw_count[0];
        wr_beat.data = lp_msg.data[0];
      end else begin
        wr_beat.sop = lp_log.sop[0];
        wr_beat.eop = lp_log.eop[0];
        wr_beat.bad = lp_log.eop[0] && lp_log.bad[0];
        // only a first beat's need is read, by the arbiter's credit check
        wr_beat.need = lp_log.sop[0] ? data_credits(lp_log.payload_dw[0]) : '0;
        wr_beat.dw_count = lp_log.dw_count[0];
        wr_beat.data = lp_log.data[0];
      end
    end

    assign wr_sop = msg_take || (log_take && lp_log.sop[0]);

    nk_egress_ram_q #(
        .WIDTH($bits(beat_t)),
        .DEPTH(LP_BEATS),
        .LANES(LANES),
        .CTRL_LSB($bits(beat_t) - 4 - CR_DATA_W),
        .CTRL_W(4 + CR_DATA_W)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push(LANES'(msg_take || log_take)),
        .push_data({LANES{wr_beat}}),
        .pop(pop),
        .head_valid(queue_valid),
        .head_data(queue_head),
        /* verilator lint_off PINCONNECTEMPTY */
        // the beat count below tells the same
        .empty(),
        /* verilator lint_on PINCONNECTEMPTY */
        .stored(stored),
        .held(held),
        .bypass_only(bypass_only),
        .room_after_push(room_after_push)
    );

    assign head_valid = queue_valid[LANES-1:0];
    assign head = queue_head[LANES-1:0];

    // TLP starts among the popped beats
    logic [CNT_W-1:0] pop_starts;

    always_comb begin
      pop_starts = '0;
      for (int k = 0; k < LANES; k++) begin
        if (32'(pop) > k && queue_head[k].sop) pop_starts += CNT_W'(1);
      end
    end

    // Beats and TLPs held, and TLPs that may be granted. The late pop only selects. With one
    // lane, a last beat written into the RAM in cycle n is at the head in cycle n + 3 at the
    // earliest, so its TLP counts a cycle late (stored_done) and may be granted in n + 2.
    // Granted in n + 1, a two-beat TLP would leave TX a one-cycle gap before its last beat.
    // No other TLP completes in the cycle of a late count, since the push after a RAM write
    // goes to the RAM as well, but the count adds both all the same.
    logic [COUNT_W-1:0] beats_in;
    logic [$bits(tlps)-1:0] tlps_in;
    logic late;

    assign beats_in = beats + COUNT_W'(msg_take || log_take);
    assign tlps_in = tlps + $bits(tlps)'(wr_sop);
    assign late = LANES == 1 && stored;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        beats <= '0;
        tlps <= '0;
        done_count <= '0;
        read_count <= '0;
        stored_done <= 1'b0;
      end else begin
        beats <= beats_in - COUNT_W'(pop);
        tlps <= tlps_in - $bits(tlps)'(pop_starts);
        stored_done <= last_take && late;
        done_count <= done_count + count_t'(last_take && !late) + count_t'(stored_done);
        read_count <= read_count + count_t'(pop_starts);
      end
    end

    // The containment flush counts a TLP as soon as its last beat is in, and drops it once
    // it may be granted.
    assign head_complete = (LANES == 1 || (queue_valid[0] && queue_head[0].sop)) &&
        done_count != read_count;
    assign complete_tlps = $bits(complete_tlps)'(done_count - read_count + count_t'(stored_done));

    if (LANES == 1) begin : g_one_start
      assign can_start = '1;

      /* verilator lint_off UNUSEDSIGNAL */
      /* slang lint_off unused-but-set-variable */
      logic unused_start;
      assign unused_start = (^held) ^ bypass_only ^ room_after_push;
      /* slang lint_on unused-but-set-variable */
      /* verilator lint_on UNUSEDSIGNAL */

    end else begin : g_two_starts
      // eop halves written and popped, for the whole-TLP test
      count_t eops_out;
      logic [CNT_W-1:0] pop_eops;

      always_comb begin
        pop_eops = '0;
        for (int k = 0; k < LANES; k++) begin
          if (32'(pop) > k && queue_head[k].eop) pop_eops += CNT_W'(1);
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          eops_out <= '0;
        end else begin
          eops_out <= eops_out + count_t'(pop_eops);
        end
      end

      assign can_start = half_q_start(
          queue_valid, queue_head, held, bypass_only, room_after_push, done_count - eops_out
      );
    end

    // the writers' tracked bits have no meaning here, and a message is one beat
    /* verilator lint_off UNUSEDSIGNAL */
    /* slang lint_off unused-but-set-variable */
    logic unused_tracked;
    assign unused_tracked = lp_log.tracked[0] ^ lp_msg.tracked[0] ^ lp_msg.sop[0] ^
        lp_msg.eop[0] ^ (^lp_log.pfx[0]) ^ (^lp_msg.pfx[0]);
    /* slang lint_on unused-but-set-variable */
    /* verilator lint_on UNUSEDSIGNAL */

  end else begin : g_flops
    localparam int unsigned KEEP_W = HDR_W + 64;

    typedef struct packed {
      logic bad;
      logic [CR_DATA_W-1:0] need;
      logic [DW_CNT_W-1:0] dw_count;
      logic [KEEP_W-1:0] data;
    } msg_t;

    msg_t push_msg;
    msg_t head_msg;
    logic empty;
    logic full;
    logic [$clog2(LP_MSG_ENTRIES+1)-1:0] count;

    assign lp_msg.ready = !full;
    assign lp_log.ready = 1'b0;
    assign wr_sop = lp_msg.valid[0] && !full;

    assign push_msg = '{
            bad: lp_msg.bad[0],
            need: data_credits(lp_msg.payload_dw[0]),
            dw_count: lp_msg.dw_count[0],
            data: lp_msg.data[0][KEEP_W-1:0]
        };

    nk_fifo #(
        .WIDTH($bits(msg_t)),
        .DEPTH(LP_MSG_ENTRIES)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push(wr_sop),
        .push_data(push_msg),
        .pop(pop != '0),
        .head(head_msg),
        .empty(empty),
        .full(full),
        .count(count)
    );

    assign complete_tlps = $bits(complete_tlps)'(count);

    // one message per beat, in lane 0
    always_comb begin
      head = '0;
      head[0].sop = 1'b1;
      head[0].eop = 1'b1;
      head[0].tracked = 1'b1;
      head[0].bad = head_msg.bad;
      head[0].need = head_msg.need;
      head[0].dw_count = head_msg.dw_count;
      head[0].data[KEEP_W-1:0] = head_msg.data;
      head_valid = '0;
      head_valid[0] = !empty;
      can_start = '0;
      can_start[0] = {LANES{!empty}};
    end

    assign head_complete = !empty;

    // C TX carries no log records, and a message is one beat of at most two data dwords
    /* verilator lint_off UNUSEDSIGNAL */
    /* slang lint_off unused-but-set-variable */
    logic unused_log;
    assign unused_log = lp_log.valid[0] ^ log_request ^ lp_log.sop[0] ^ lp_log.eop[0] ^ (^lp_log.data[0]) ^
        (^lp_log.dw_count[0]) ^ (^lp_log.payload_dw[0]) ^ lp_log.bad[0] ^ lp_log.tracked[0] ^
        lp_msg.sop[0] ^ lp_msg.eop[0] ^ lp_msg.tracked[0] ^ (^lp_msg.data[0][DATA_W-1:KEEP_W]) ^
        (^lp_log.pfx[0]) ^ (^lp_msg.pfx[0]);
    /* slang lint_on unused-but-set-variable */
    /* verilator lint_on UNUSEDSIGNAL */
  end

endmodule
