// LP queue: the bridge's own posted writes. With LP_RAM set it merges record TLPs from
// lp_log and one-beat MSI-X messages from lp_msg at TLP boundaries into a RAM queue, a
// message going first when both wait at a boundary. Without LP_RAM it holds only one-beat
// messages in flops. A TLP may be granted once its last beat is in, or a cycle later when
// that beat went into the RAM, so that every beat reaches TX in the cycle after the one
// before it.
module nk_egress_lp
  import nk_pkg::*;
  import nk_egress_pkg::*;
#(
    parameter bit LP_RAM = 1'b1
) (
    input logic clk,
    input logic rst_n,
    nk_qwr_if.dst lp_log,
    nk_qwr_if.dst lp_msg,
    input logic pop,
    output logic head_valid,
    output logic head_complete,
    output beat_t head,
    output logic wr_sop,
    output logic [$clog2(LP_TLPS+1)-1:0] complete_tlps
);

  if (LP_RAM) begin : g_ram
    localparam int unsigned COUNT_W = $clog2(LP_BEATS + 3);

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

    assign beat_room = beats < COUNT_W'(LP_BEATS);
    assign tlp_room = tlps < $bits(tlps)'(LP_TLPS);

    // merge at TLP boundaries
    assign lp_msg.ready = !log_busy && beat_room && tlp_room;
    assign lp_log.ready = beat_room && (log_busy || (tlp_room && !lp_msg.valid[0]));
    assign msg_take = lp_msg.valid[0] && lp_msg.ready;
    assign log_take = lp_log.valid[0] && lp_log.ready;
    assign last_take = msg_take || (log_take && lp_log.eop[0]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        log_busy <= 1'b0;
      end else if (log_take) begin
        log_busy <= !lp_log.eop[0];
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
        .DEPTH(LP_BEATS)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push(msg_take || log_take),
        .push_data(wr_beat),
        .pop(pop),
        .head_valid(head_valid),
        .head_data(head),
        /* verilator lint_off PINCONNECTEMPTY */
        // the beat count below tells the same
        .empty(),
        /* verilator lint_on PINCONNECTEMPTY */
        .stored(stored)
    );

    // Beats and TLPs held, and TLPs that may be granted. The late pop only selects. A last
    // beat written into the RAM in cycle n is at the head in cycle n + 3 at the earliest, so
    // its TLP counts a cycle late (stored_done) and may be granted in n + 2. Granted in
    // n + 1, a two-beat TLP would leave TX a one-cycle gap before its last beat. No other TLP
    // completes in the cycle of a late count, since the push after a RAM write goes to the
    // RAM as well, but the count adds both all the same.
    logic [COUNT_W-1:0] beats_in;
    logic [$bits(tlps)-1:0] tlps_in;

    assign beats_in = beats + COUNT_W'(msg_take || log_take);
    assign tlps_in  = tlps + $bits(tlps)'(wr_sop);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        beats <= '0;
        tlps <= '0;
        done_count <= '0;
        read_count <= '0;
        stored_done <= 1'b0;
      end else begin
        beats <= pop ? beats_in - 1'b1 : beats_in;
        tlps <= (pop && head.sop) ? tlps_in - 1'b1 : tlps_in;
        stored_done <= last_take && stored;
        done_count <= done_count + count_t'(last_take && !stored) + count_t'(stored_done);
        if (pop && head.sop) read_count <= read_count + 1'b1;
      end
    end

    // The containment flush counts a TLP as soon as its last beat is in, and drops it once
    // it may be granted.
    assign head_complete = done_count != read_count;
    assign complete_tlps = $bits(complete_tlps)'(done_count - read_count + count_t'(stored_done));

    // the writers' tracked bits have no meaning here, and a message is one beat
    /* verilator lint_off UNUSEDSIGNAL */
    /* slang lint_off unused-but-set-variable */
    logic unused_tracked;
    assign unused_tracked = lp_log.tracked[0] ^ lp_msg.tracked[0] ^ lp_msg.sop[0] ^ lp_msg.eop[0];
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
        .pop(pop),
        .head(head_msg),
        .empty(empty),
        .full(full),
        .count(count)
    );

    assign complete_tlps = $bits(complete_tlps)'(count);

    always_comb begin
      head = '0;
      head.sop = 1'b1;
      head.eop = 1'b1;
      head.tracked = 1'b1;
      head.bad = head_msg.bad;
      head.need = head_msg.need;
      head.dw_count = head_msg.dw_count;
      head.data[KEEP_W-1:0] = head_msg.data;
    end

    assign head_valid = !empty;
    assign head_complete = !empty;

    // C TX carries no log records, and a message is one beat of at most two data dwords
    /* verilator lint_off UNUSEDSIGNAL */
    /* slang lint_off unused-but-set-variable */
    logic unused_log;
    assign unused_log = lp_log.valid[0] ^ lp_log.sop[0] ^ lp_log.eop[0] ^ (^lp_log.data[0]) ^
        (^lp_log.dw_count[0]) ^ (^lp_log.payload_dw[0]) ^ lp_log.bad[0] ^ lp_log.tracked[0] ^
        lp_msg.sop[0] ^ lp_msg.eop[0] ^ lp_msg.tracked[0] ^ (^lp_msg.data[0][DATA_W-1:KEEP_W]);
    /* slang lint_on unused-but-set-variable */
    /* verilator lint_on UNUSEDSIGNAL */
  end

endmodule
