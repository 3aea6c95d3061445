// Log writer. Records from the drain reserve space in their guest's ring as they arrive (once
// one does not fit, the rest of that guest's epoch is dropped) and wait in a 32-slot buffer
// shared by all guests, with a small queue of runs that tells which guest each stretch of
// slots belongs to. Once a guest's old epoch has left the chassis ingress pipeline we pack its
// run, header slot first, into MWr TLPs of up to the max payload size, cut at the ring end,
// at 4 KiB and where the run ends, one beat per cycle. When a guest's drain is done we write
// its producer index, then its completion record, then pulse its epoch interrupt. Closes go
// between record TLPs, one guest at a time, lowest guest first.
module nk_logwr
  import nk_pkg::*;
#(
    parameter int unsigned GUESTS = MAX_GUESTS,
    parameter int unsigned RING_IDX_W = 20
) (
    input logic clk,
    input logic rst_n,

    // records from the drain
    output logic rec_ready,
    input logic rec_push,
    input logic [4:0][127:0] rec_slots,
    input logic [2:0] rec_count,
    input logic rec_full,
    input logic [GUEST_W-1:0] rec_guest,
    input logic [MAX_GUESTS-1:0] work_idle,

    // epoch state per guest
    input logic [MAX_GUESTS-1:0] pipe_clear,
    input logic [MAX_GUESTS-1:0] drain_done,
    input logic [MAX_GUESTS-1:0] draining,
    input logic [MAX_GUESTS-1:0] old_parity,
    input logic [MAX_GUESTS-1:0] parity,
    input logic [MAX_GUESTS-1:0][EPOCH_W-1:0] closing_epoch,
    input logic [MAX_GUESTS-1:0][TIME_W-1:0] cut_time,

    // settings per guest
    input logic [MAX_GUESTS-1:0][ADDR_W-1:4] ring_base,
    input logic [MAX_GUESTS-1:0][RING_IDX_W-1:0] ring_mask,
    input logic [MAX_GUESTS-1:0][RING_IDX_W-1:0] ring_cons,
    input logic [MAX_GUESTS-1:0][ADDR_W-1:2] crec_addr,
    input logic [MAX_GUESTS-1:0][ADDR_W-1:2] pidx_addr,
    input logic [15:0] requester_id,
    input logic [2:0] max_payload,

    // overflow sources
    input logic discard,
    input logic [GUEST_W-1:0] discard_guest,
    input logic discard_parity,
    input logic host_contained,

    nk_qwr_if.src lp,
    output logic lp_request,

    output logic [MAX_GUESTS-1:0][RING_IDX_W-1:0] ring_prod,
    output logic [MAX_GUESTS-1:0][1:0] ovf_parity,
    output logic [MAX_GUESTS-1:0] ovf_set,
    output logic [2:0] records_written,
    output logic [GUEST_W-1:0] records_guest,
    output logic [MAX_GUESTS-1:0] rec_busy,
    output logic [MAX_GUESTS-1:0] epoch_done
);

  localparam int unsigned LANES = 8;
  localparam int unsigned ROWS = 4;
  localparam int unsigned BUF_SLOTS = LANES * ROWS;
  localparam int unsigned PTR_W = $clog2(BUF_SLOTS);
  localparam int unsigned CNT_W = PTR_W + 1;
  localparam int unsigned RUNS = 8;
  localparam int unsigned RUN_PTR_W = $clog2(RUNS);
  localparam int unsigned RUN_CNT_W = RUN_PTR_W + 1;
  localparam int unsigned GROUP_MAX = 5;
  localparam int unsigned TLP_SLOTS_MAX = 32;
  localparam int unsigned LIM_W = 6;
  localparam logic [1:0] PLAN_READY = 2'd3;
  localparam int unsigned ROOM_MAX = 15;
  localparam int unsigned SLOT_BYTES_SHIFT = 4;
  localparam int unsigned SLOTS_PER_PAGE = 256;
  localparam logic [3:0] LAST_BE_NONE = 4'h0;
  localparam logic [3:0] BE_ALL = 4'hF;
  localparam int unsigned CREC_OVF_BIT = HDR_W + EPOCH_W;

  // MWr header in the 128-bit slot, 3-DW below 4 GiB
  function automatic logic [HDR_W-1:0] mwr_header(
      input logic [ADDR_W-1:2] addr, input logic [9:0] length, input logic [3:0] last_be,
      input logic [15:0] requester);
    logic [31:0] dw0;
    logic [31:0] dw1;
    logic is_4dw;
    is_4dw = (addr[ADDR_W-1:32] != '0);
    dw0 = {is_4dw ? FT_MWR64 : FT_MWR32, 14'd0, length};
    dw1 = {requester, 8'd0, last_be, BE_ALL};
    if (is_4dw) return {addr[31:2], 2'b00, addr[ADDR_W-1:32], dw1, dw0};
    return {32'd0, addr[31:2], 2'b00, dw1, dw0};
  endfunction

  // Ring space per guest. The room is registered, saturated at 15 slots, and corrected by the
  // previous cycle's reservation, so the check at the push is a 4-bit compare.
  logic [MAX_GUESTS-1:0][RING_IDX_W-1:0] reserve;
  logic [MAX_GUESTS-1:0][3:0] room_sat;
  logic [MAX_GUESTS-1:0][2:0] accepted_prev;
  logic [MAX_GUESTS-1:0] dropping;
  logic [3:0] room;
  logic [2:0] accept;
  logic drop;
  logic run_room;

  assign room = (room_sat[rec_guest] > 4'(accepted_prev[rec_guest]))
      ? room_sat[rec_guest] - 4'(accepted_prev[rec_guest]) : 4'd0;

  always_comb begin
    accept = '0;
    drop   = 1'b0;
    if (rec_push && !dropping[rec_guest] && rec_count != '0) begin
      if (rec_full) begin
        accept = (room >= 4'(GROUP_MAX)) ? 3'(GROUP_MAX) : 3'd0;
        drop   = (room < 4'(GROUP_MAX));
      end else begin
        accept = (room >= 4'(rec_count)) ? rec_count : room[2:0];
        drop   = (room < 4'(rec_count));
      end
    end
  end

  assign records_written = (rec_push && rec_full) ? 3'(accept == 3'(GROUP_MAX)) : accept;
  assign records_guest   = rec_guest;

  for (genvar g = 0; g < MAX_GUESTS; g++) begin : g_ring
    if (g < GUESTS) begin : g_used
      logic mine;
      logic [RING_IDX_W-1:0] free_slots;

      assign mine = (rec_guest == GUEST_W'(g));
      assign free_slots = (ring_cons[g] - reserve[g] - 1'b1) & ring_mask[g];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          reserve[g] <= '0;
          room_sat[g] <= '0;
          accepted_prev[g] <= '0;
          dropping[g] <= 1'b0;
        end else begin
          reserve[g] <= (reserve[g] + RING_IDX_W'(mine ? accept : 3'd0)) & ring_mask[g];
          room_sat[g] <= (free_slots > RING_IDX_W'(ROOM_MAX)) ? 4'(ROOM_MAX) : free_slots[3:0];
          accepted_prev[g] <= mine ? accept : 3'd0;
          if (epoch_done[g]) begin
            dropping[g] <= 1'b0;
          end else if (drop && mine) begin
            dropping[g] <= 1'b1;
          end
        end
      end
    end else begin : g_unused
      assign reserve[g] = '0;
      assign room_sat[g] = '0;
      assign accepted_prev[g] = '0;
      assign dropping[g] = 1'b1;
    end
  end

  // slot buffer, eight lanes so that five writes and four reads never meet in one lane
  logic [LANES-1:0][ROWS-1:0][127:0] lanes;
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [CNT_W-1:0] count;
  logic [2:0] pop;
  logic [3:0][127:0] head_slots;

  assign rec_ready = (count <= CNT_W'(BUF_SLOTS - GROUP_MAX)) && run_room;

  // The group is widened to one slot per lane, so that every lane's offset indexes a slot.
  // The slots past the group are zero and never written, because accept is at most GROUP_MAX.
  logic [LANES-1:0][127:0] lane_slots;

  always_comb begin
    lane_slots = '0;
    lane_slots[GROUP_MAX-1:0] = rec_slots;
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [2:0] offset;
      logic [1:0] row;
      offset = 3'(lane) - write_ptr[2:0];
      row = write_ptr[PTR_W-1:3] + 2'(3'(lane) < write_ptr[2:0]);
      if (offset < accept) lanes[lane][row] <= lane_slots[offset];
    end
  end

  always_comb begin
    logic [LANES-1:0][127:0] lane_out;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [1:0] row;
      row = read_ptr[PTR_W-1:3] + 2'(3'(lane) < read_ptr[2:0]);
      lane_out[lane] = lanes[lane][row];
    end
    for (int s = 0; s < 4; s++) begin
      head_slots[s] = lane_out[read_ptr[2:0]+3'(s)];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      write_ptr <= write_ptr + PTR_W'(accept);
      read_ptr <= read_ptr + PTR_W'(pop);
      count <= count + CNT_W'(accept) - CNT_W'(pop);
    end
  end

  // Runs: consecutive slots of one guest in the buffer, oldest first. A push of the tail
  // run's guest extends it, any other push opens a new run. Pops always come from the head
  // run, because a TLP never takes more than the head run holds.
  logic [RUNS-1:0][GUEST_W-1:0] run_guest;
  logic [RUNS-1:0][CNT_W-1:0] run_len;
  logic [RUN_PTR_W-1:0] run_rd;
  logic [RUN_PTR_W-1:0] run_wr;
  logic [RUN_PTR_W-1:0] run_tail;
  logic [RUN_CNT_W-1:0] run_count;
  logic [GUEST_W-1:0] head_guest;
  logic [CNT_W-1:0] head_run;
  logic run_extend;
  logic run_open;
  logic run_close;
  logic [RUNS-1:0][CNT_W-1:0] run_len_next;
  logic [RUN_PTR_W-1:0] run_rd_step;
  logic [GUEST_W-1:0] head_stay;
  logic [GUEST_W-1:0] head_move;
  logic [CNT_W-1:0] head_len;
  logic [CNT_W-1:0] head_len_next;
  logic [CNT_W-1:0] len_stay;
  logic [CNT_W-1:0] len_move;

  assign run_tail   = run_wr - 1'b1;
  assign head_run   = (run_count != '0) ? head_len : '0;
  assign run_extend = (accept != '0) && (run_count != '0) && (run_guest[run_tail] == rec_guest);
  assign run_open   = (accept != '0) && !run_extend;
  assign run_room   = (run_count < RUN_CNT_W'(RUNS));

  always_comb begin
    for (int r = 0; r < RUNS; r++) begin
      run_len_next[r] = run_len[r];
      if (RUN_PTR_W'(r) == run_rd && run_count != '0) run_len_next[r] -= CNT_W'(pop);
      if (RUN_PTR_W'(r) == run_tail && run_extend) run_len_next[r] += CNT_W'(accept);
    end
  end

  // the head run's entry of run_len_next, from its own register
  always_comb begin
    head_len_next = head_len;
    if (run_count != '0) head_len_next -= CNT_W'(pop);
    if (run_tail == run_rd && run_extend) head_len_next += CNT_W'(accept);
  end

  assign run_close = (run_count != '0) && (head_len_next == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_guest <= '0;
      run_len <= '0;
      run_rd <= '0;
      run_wr <= '0;
      run_count <= '0;
    end else begin
      run_len <= run_len_next;
      if (run_open) begin
        run_guest[run_wr] <= rec_guest;
        run_len[run_wr] <= CNT_W'(accept);
        run_wr <= run_wr + 1'b1;
      end
      if (run_close) run_rd <= run_rd + 1'b1;
      run_count <= run_count + RUN_CNT_W'(run_open) - RUN_CNT_W'(run_close);
    end
  end

  // The head run's guest and length have registers of their own that always equal
  // run_guest[run_rd] and run_len[run_rd], loaded from the table's next state. The guest fans
  // out to the plan's adders and the pop, and both missed the clock through the table's read
  // mux.
  assign run_rd_step = run_rd + 1'b1;
  assign head_stay = (run_open && run_wr == run_rd) ? rec_guest : run_guest[run_rd];
  assign head_move = (run_open && run_wr == run_rd_step) ? rec_guest : run_guest[run_rd_step];
  assign len_stay = (run_open && run_wr == run_rd) ? CNT_W'(accept) : head_len_next;
  assign len_move = (run_open && run_wr == run_rd_step) ? CNT_W'(accept)
      : run_len_next[run_rd_step];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_guest <= '0;
      head_len   <= '0;
    end else begin
      head_guest <= run_close ? head_move : head_stay;
      head_len   <= run_close ? len_move : len_stay;
    end
  end

  // slots of each guest in the buffer
  logic [MAX_GUESTS-1:0][CNT_W-1:0] guest_slots;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guest_slots <= '0;
    end else begin
      for (int g = 0; g < MAX_GUESTS; g++) begin
        guest_slots[g] <= guest_slots[g]
            + ((rec_guest == GUEST_W'(g)) ? CNT_W'(accept) : '0)
            - ((head_guest == GUEST_W'(g)) ? CNT_W'(pop) : '0);
      end
    end
  end

  // Next TLP's address and slot limit for the head guest, three stages behind the emit
  // index. The plan is valid three cycles after the last emit and only for the guest it was
  // made for.
  logic [MAX_GUESTS-1:0][RING_IDX_W-1:0] emit_idx;
  logic [GUEST_W-1:0] plan_guest_early;
  logic [GUEST_W-1:0] plan_guest;
  logic [32:4] plan_lo;
  logic [RING_IDX_W:0] plan_to_end;
  logic [ADDR_W-1:2] plan_addr;
  logic [LIM_W-1:0] plan_limit;
  logic [1:0] plan_age;
  logic plan_valid;
  logic emit_moved;

  logic [8:0] to_page;
  logic [8:0] to_mps;
  logic [RING_IDX_W:0] limit;
  logic [MAX_GUESTS-1:0][32:4] guest_lo;
  logic [MAX_GUESTS-1:0][RING_IDX_W:0] guest_to_end;

  // Each guest's low record address is registered ahead of the head guest's select, which
  // would otherwise lead into the adder. It lags the emit index by a cycle, so a plan is
  // valid three cycles after an emit instead of two. The ring base of a draining guest is
  // held, so only the emit index moves it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guest_lo <= '0;
    end else begin
      for (int g = 0; g < MAX_GUESTS; g++) begin
        guest_lo[g] <= {1'b0, ring_base[g][31:4]} + 29'(emit_idx[g]);
      end
    end
  end

  always_comb begin
    for (int g = 0; g < MAX_GUESTS; g++) begin
      guest_to_end[g] = {1'b0, ring_mask[g] - emit_idx[g]} + 1'b1;
    end
  end

  always_comb begin
    to_page = 9'(SLOTS_PER_PAGE) - 9'(plan_lo[11:SLOT_BYTES_SHIFT]);
    to_mps  = 9'(size_code_bytes(max_payload) >> SLOT_BYTES_SHIFT);
    limit   = (RING_IDX_W + 1)'(TLP_SLOTS_MAX);
    if (plan_to_end < limit) limit = plan_to_end;
    if ((RING_IDX_W + 1)'(to_page) < limit) limit = (RING_IDX_W + 1)'(to_page);
    if ((RING_IDX_W + 1)'(to_mps) < limit) limit = (RING_IDX_W + 1)'(to_mps);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_guest_early <= '0;
      plan_guest <= '0;
      plan_lo <= '0;
      plan_to_end <= '0;
      plan_addr <= '0;
      plan_limit <= '0;
      plan_age <= '0;
    end else begin
      plan_guest_early <= head_guest;
      plan_lo <= guest_lo[head_guest];
      plan_to_end <= guest_to_end[head_guest];
      plan_guest <= plan_guest_early;
      plan_addr <= {ring_base[plan_guest_early][63:32] + 32'(plan_lo[32]), plan_lo[31:4], 2'b00};
      plan_limit <= LIM_W'(limit);

      if (emit_moved) begin
        plan_age <= '0;
      end else if (plan_age != PLAN_READY) begin
        plan_age <= plan_age + 1'b1;
      end
    end
  end

  assign plan_valid = (plan_age == PLAN_READY) && (plan_guest == head_guest);

  // Close pick, registered: the lowest guest whose drain is done and that has no slot left
  // in the buffer. A guest stays done until its own epoch_done, so the pick cannot go stale
  // except for the guest whose completion record LP took in the previous cycle.
  logic [MAX_GUESTS-1:0] close_candidates;
  logic close_found;
  logic [GUEST_W-1:0] close_found_guest;
  logic close_valid;
  logic [GUEST_W-1:0] close_next;

  typedef enum logic [1:0] {
    CLOSE_IDLE,
    CLOSE_PIDX,
    CLOSE_CREC
  } close_state_e;

  close_state_e close_state;
  logic [GUEST_W-1:0] close_guest;

  always_comb begin
    for (int g = 0; g < MAX_GUESTS; g++) begin
      close_candidates[g] = (g < GUESTS) && drain_done[g] && !epoch_done[g]
          && (guest_slots[g] == '0)
          && !(close_state != CLOSE_IDLE && close_guest == GUEST_W'(g));
    end
    close_found = 1'b0;
    close_found_guest = '0;
    for (int g = MAX_GUESTS - 1; g >= 0; g--) begin
      if (close_candidates[g]) begin
        close_found = 1'b1;
        close_found_guest = GUEST_W'(g);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_valid <= 1'b0;
      close_next  <= '0;
    end else begin
      close_valid <= close_found;
      close_next  <= close_found_guest;
    end
  end

  // emitter
  logic out_valid;
  logic out_sop;
  logic out_eop;
  logic [DATA_W-1:0] out_data;
  logic [DW_CNT_W-1:0] out_dw_count;
  logic [10:0] out_payload_dw;
  logic out_prod_valid;
  logic [RING_IDX_W-1:0] out_prod;
  logic out_record;
  logic [GUEST_W-1:0] out_guest;
  logic out_crec;
  logic out_load;
  logic tlp_active;
  logic [LIM_W-1:0] remaining;
  logic start_tlp;
  logic start_close;
  logic flush;
  logic [LIM_W-1:0] tlp_slots;
  logic [LIM_W-1:0] beat_slots;
  logic [RING_IDX_W-1:0] tlp_end;

  // The completion record's overflow flag must be the epoch's state in the cycle in which
  // LP takes the record, and a host containment can declare overflow for the epoch while the
  // record waits. So the record is shown to LP only in a cycle in which LP is ready, and
  // lp_request tells LP's turn logic that it waits. lp.ready does not depend on lp.valid.
  logic crec_contained;

  assign lp_request = out_valid;
  assign lp.valid[0] = out_valid && (!out_crec || lp.ready);
  assign lp.sop[0] = out_sop;
  assign lp.eop[0] = out_eop;
  assign lp.data[0] = {
    out_data[DATA_W-1:CREC_OVF_BIT+1],
    out_data[CREC_OVF_BIT] || (out_crec && (crec_contained || host_contained)),
    out_data[CREC_OVF_BIT-1:0]
  };
  assign lp.dw_count[0] = out_dw_count;
  assign lp.payload_dw[0] = out_payload_dw;
  assign lp.bad[0] = 1'b0;
  assign lp.tracked[0] = 1'b0;
  assign lp.pfx[0] = '0;

  assign out_load = !out_valid || lp.ready;

  // a run that another guest's run follows, or that nothing will extend, goes out partial
  assign flush = (run_count > RUN_CNT_W'(1)) || !rec_ready || work_idle[head_guest];
  assign tlp_slots = (CNT_W'(plan_limit) < head_run) ? plan_limit : LIM_W'(head_run);
  assign start_close = out_load && !tlp_active && (close_state == CLOSE_IDLE) && close_valid
      && !epoch_done[close_next];
  assign start_tlp = out_load && !tlp_active && (close_state == CLOSE_IDLE) && !start_close
      && pipe_clear[head_guest] && plan_valid && (head_run != '0)
      && ((head_run >= CNT_W'(plan_limit)) || flush);
  assign emit_moved = start_tlp;
  assign tlp_end = (emit_idx[head_guest] + RING_IDX_W'(tlp_slots)) & ring_mask[head_guest];

  always_comb begin
    beat_slots = '0;
    if (start_tlp) begin
      beat_slots = (tlp_slots > LIM_W'(3)) ? LIM_W'(3) : tlp_slots;
    end else if (out_load && tlp_active) begin
      beat_slots = (remaining > LIM_W'(4)) ? LIM_W'(4) : remaining;
    end
    pop = 3'(beat_slots);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_sop <= 1'b0;
      out_eop <= 1'b0;
      out_dw_count <= '0;
      out_payload_dw <= '0;
      out_prod_valid <= 1'b0;
      out_prod <= '0;
      out_record <= 1'b0;
      out_guest <= '0;
      out_crec <= 1'b0;
      tlp_active <= 1'b0;
      remaining <= '0;
      emit_idx <= '0;
      close_state <= CLOSE_IDLE;
      close_guest <= '0;
    end else if (out_load) begin
      out_valid <= 1'b0;
      out_prod_valid <= 1'b0;
      out_record <= 1'b0;
      out_crec <= 1'b0;

      if (start_close) begin
        out_valid <= 1'b1;
        out_sop <= 1'b1;
        out_eop <= 1'b1;
        out_dw_count <= DW_CNT_W'(HDR_SLOT_DW + 1);
        out_payload_dw <= 11'd1;
        out_guest <= close_next;
        close_guest <= close_next;
        close_state <= CLOSE_PIDX;
      end else if (start_tlp) begin
        out_valid <= 1'b1;
        out_sop <= 1'b1;
        out_eop <= (tlp_slots <= LIM_W'(3));
        out_dw_count <= (tlp_slots <= LIM_W'(3)) ? DW_CNT_W'(HDR_SLOT_DW + 4 * tlp_slots)
            : DW_CNT_W'(BEAT_DW);
        out_payload_dw <= 11'(4 * tlp_slots);
        out_prod_valid <= (tlp_slots <= LIM_W'(3));
        out_prod <= tlp_end;
        out_record <= 1'b1;
        out_guest <= head_guest;
        tlp_active <= (tlp_slots > LIM_W'(3));
        remaining <= tlp_slots - beat_slots;
        emit_idx[head_guest] <= tlp_end;
      end else if (tlp_active) begin
        out_valid <= 1'b1;
        out_sop <= 1'b0;
        out_eop <= (remaining <= LIM_W'(4));
        out_dw_count <= DW_CNT_W'(4 * beat_slots);
        out_prod_valid <= (remaining <= LIM_W'(4));
        out_record <= 1'b1;
        tlp_active <= (remaining > LIM_W'(4));
        remaining <= remaining - beat_slots;
      end else if (close_state == CLOSE_PIDX) begin
        out_valid <= 1'b1;
        out_sop <= 1'b1;
        out_eop <= 1'b1;
        out_dw_count <= DW_CNT_W'(HDR_SLOT_DW + 8);
        out_payload_dw <= 11'd8;
        out_crec <= 1'b1;
        close_state <= CLOSE_CREC;
      end else if (close_state == CLOSE_CREC) begin
        close_state <= CLOSE_IDLE;
      end
    end
  end

  // Containment seen since the completion record was built. While the record waits, its guest
  // has no record or pending write of the closing epoch left, so a host containment is the
  // only overflow that can still reach that epoch.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crec_contained <= 1'b0;
    end else if (out_load) begin
      crec_contained <= host_contained;
    end else begin
      crec_contained <= crec_contained || host_contained;
    end
  end

  // beat data; slots past the end of the TLP are zero
  always_ff @(posedge clk) begin
    if (out_load) begin
      if (start_close) begin
        out_data <= {
          352'd0,
          32'(emit_idx[close_next]),
          mwr_header(pidx_addr[close_next], 10'd1, LAST_BE_NONE, requester_id)
        };
      end else if (start_tlp) begin
        out_data[HDR_W-1:0] <= mwr_header(
            plan_addr[ADDR_W-1:2], 10'(4 * tlp_slots), BE_ALL, requester_id
        );
        for (int s = 0; s < 3; s++) begin
          out_data[HDR_W*(s+1)+:HDR_W] <= (LIM_W'(s) < beat_slots) ? head_slots[s] : '0;
        end
      end else if (tlp_active) begin
        for (int s = 0; s < 4; s++) begin
          out_data[HDR_W*s+:HDR_W] <= (LIM_W'(s) < beat_slots) ? head_slots[s] : '0;
        end
      end else if (close_state == CLOSE_PIDX) begin
        out_data <= {
          128'd0,
          96'd0,
          32'(emit_idx[close_guest]),
          cut_time[close_guest],
          21'd0,
          close_guest,
          7'd0,
          ovf_parity[close_guest][old_parity[close_guest]],
          closing_epoch[close_guest],
          mwr_header(crec_addr[close_guest], 10'd8, BE_ALL, requester_id)
        };
      end
    end
  end

  // producer index, advanced when a record TLP's last beat is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_prod  <= '0;
      epoch_done <= '0;
    end else begin
      if (lp.valid[0] && lp.ready && out_prod_valid) ring_prod[out_guest] <= out_prod;
      epoch_done <= '0;
      epoch_done[close_guest] <= lp.valid[0] && lp.ready && out_crec;
    end
  end

  // records accepted and not yet in LP
  always_comb begin
    for (int g = 0; g < MAX_GUESTS; g++) begin
      rec_busy[g] = (guest_slots[g] != '0) || (out_valid && out_record && out_guest == GUEST_W'(g));
    end
  end

  // overflow per guest and parity, cleared only by the epoch's completion record
  logic [MAX_GUESTS-1:0][1:0] ovf_mark;

  always_comb begin
    ovf_mark = '0;
    for (int g = 0; g < GUESTS; g++) begin
      if (drop && rec_guest == GUEST_W'(g)) ovf_mark[g][old_parity[g]] = 1'b1;
      if (discard && discard_guest == GUEST_W'(g)) ovf_mark[g][discard_parity] = 1'b1;
      if (host_contained) ovf_mark[g][parity[g]] = 1'b1;

      // The flush drops records of a draining epoch that already wait in LP, while its
      // producer index and completion record are made later and kept, so that epoch loses
      // them too.
      if (host_contained && draining[g] && !epoch_done[g]) ovf_mark[g][old_parity[g]] = 1'b1;
    end
  end

  always_comb begin
    for (int g = 0; g < MAX_GUESTS; g++) ovf_set[g] = (ovf_mark[g] != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ovf_parity <= '0;
    end else begin
      for (int g = 0; g < MAX_GUESTS; g++) begin
        for (int p = 0; p < 2; p++) begin
          if (ovf_mark[g][p]) begin
            ovf_parity[g][p] <= 1'b1;
          end else if (epoch_done[g] && old_parity[g] == p[0]) begin
            ovf_parity[g][p] <= 1'b0;
          end
        end
      end
    end
  end

endmodule
