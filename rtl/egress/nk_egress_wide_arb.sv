// TX arbitration of one port in the x16 build. Each beat is filled half by half: a TLP in
// progress takes the halves it still needs, and every half freed by the end of the TLP before
// it can take a new start, picked in round robin as in the x8 arbiter with one credit check for
// both TLPs of the beat. The second pick is made for every possible first winner in parallel
// and then selected, so it adds no arbitration in series. A first winner that can only start
// in the high half, because its second half arrives a beat later, leaves the low half idle.
module nk_egress_wide_arb
  import nk_pkg::*;
  import nk_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_QUEUES-1:0][1:0] head_valid,
    input beat_t [NUM_QUEUES-1:0][1:0] head,
    input pfx_t [NUM_QUEUES-1:0][1:0] head_pfx,
    // [queue][position][output half]
    input logic [NUM_QUEUES-1:0][1:0][1:0] can_start,
    input logic [NUM_QUEUES-1:0][1:0] eligible,
    input logic [NUM_QUEUES-1:0] drop_ok,
    output logic [NUM_QUEUES-1:0][1:0] pop_count,
    output logic [NUM_QUEUES-1:0][1:0] start_count,
    output logic [1:0] slot_start,
    output logic [1:0][NUM_QUEUES-1:0] slot_queue,
    output logic [1:0] slot_position,
    output logic [1:0] slot_drop,
    output logic [1:0] half_used,
    output logic [1:0][NUM_QUEUES-1:0] half_queue,
    output logic [1:0] half_position,
    output logic [1:0] half_drop,
    output logic dropping,
    nk_tx_if.queue tx
);

  localparam int unsigned CLS_P = 0;
  localparam int unsigned CLS_NP = 1;
  localparam int unsigned CLS_CPL = 2;
  localparam int unsigned NUM_CLASSES = 3;
  localparam int unsigned NUM_CR_TYPES = 3;
  localparam int unsigned SUM_W = CR_DATA_W + 1;

  function automatic logic [1:0] queue_cr_type(input int unsigned q);
    case (q)
      Q_FP, Q_LP: return CR_P;
      Q_NP: return CR_NP;
      default: return CR_CPL;
    endcase
  endfunction

  function automatic int unsigned queue_class(input int unsigned q);
    case (q)
      Q_FP, Q_LP: return CLS_P;
      Q_NP: return CLS_NP;
      default: return CLS_CPL;
    endcase
  endfunction

  // only FP and FC start two TLPs of their own in a beat
  function automatic logic two_starts(input int unsigned q);
    return q == Q_FP || q == Q_FC;
  endfunction

  function automatic int unsigned queue_index(input logic [NUM_QUEUES-1:0] onehot);
    int unsigned index;
    index = 0;
    for (int q = 0; q < NUM_QUEUES; q++) if (onehot[q]) index = q;
    return index;
  endfunction

  // round robin state
  typedef struct packed {
    logic [NUM_CLASSES-1:0] class_mask;
    logic lp_last;
    logic lc_last;
  } turn_t;

  function automatic logic [NUM_QUEUES-1:0] pick(input logic [NUM_QUEUES-1:0] request,
                                                 input turn_t state);
    logic [NUM_QUEUES-1:0] grant;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic blocked;
      blocked = 1'b0;
      for (int r = 0; r < NUM_QUEUES; r++) begin
        int unsigned q_class;
        int unsigned r_class;
        logic r_first;
        q_class = queue_class(q);
        r_class = queue_class(r);
        if (r == q) begin
          r_first = 1'b0;
        end else if (r_class != q_class) begin
          r_first = (state.class_mask[r_class] != state.class_mask[q_class]) ?
              state.class_mask[r_class] : (r_class < q_class);
        end else if (q_class == CLS_P) begin
          r_first = (r == Q_LP) ? !state.lp_last : state.lp_last;
        end else begin
          r_first = (r == Q_LC) ? !state.lc_last : state.lc_last;
        end
        blocked |= request[r] && r_first;
      end
      grant[q] = request[q] && !blocked;
    end
    return grant;
  endfunction

  function automatic turn_t after(input turn_t state, input logic [NUM_QUEUES-1:0] grant);
    turn_t next;
    logic [NUM_CLASSES-1:0] class_grant;
    next = state;
    class_grant = '0;
    for (int q = 0; q < NUM_QUEUES; q++) class_grant[queue_class(q)] |= grant[q];
    if (class_grant != '0) next.class_mask = ~((class_grant << 1) - 1'b1) & ~class_grant;
    if (grant[Q_FP] || grant[Q_LP]) next.lp_last = grant[Q_LP];
    if (grant[Q_FC] || grant[Q_LC]) next.lc_last = grant[Q_LC];
    return next;
  endfunction

  turn_t turn;
  logic busy;
  logic [NUM_QUEUES-1:0] current;
  logic current_drop;
  logic [NUM_CR_TYPES-1:0][CR_DATA_W:0] avail;

  // head flags gathered by queue
  logic [NUM_QUEUES-1:0] low_ready;
  logic [NUM_QUEUES-1:0] head_eop;
  logic current_eop;

  always_comb begin
    current_eop = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      low_ready[q] = can_start[q][0][0];
      head_eop[q]  = head[q][0].eop;
      current_eop |= current[q] && head[q][0].eop;
    end
  end

  // credit for one TLP, and for a second one beside a first of the same type
  logic [NUM_QUEUES-1:0][1:0] credit_one;
  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] credit_pair;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [1:0] t;
      t = queue_cr_type(q);
      for (int p = 0; p < 2; p++) begin
        credit_one[q][p] = tx.hdr_ok[t][0] &&
            (tx.data_inf[t] || avail[t] >= {1'b0, head[q][p].need});
      end
    end
    // credit_pair[x][q]: a first TLP of x at position 0, the second at its candidate
    // position behind that first
    for (int x = 0; x < NUM_QUEUES; x++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [1:0] t;
        int unsigned position;
        logic [SUM_W:0] sum;
        t = queue_cr_type(q);
        position = (q == x) ? 1 : 0;
        sum = (SUM_W + 1)'(head[x][0].need) + (SUM_W + 1)'(head[q][position].need);
        if (drop_ok[x] || queue_cr_type(x) != t) begin
          credit_pair[x][q] = credit_one[q][position];
        end else begin
          credit_pair[x][q] = tx.hdr_ok[t][1] && (tx.data_inf[t] || {1'b0, avail[t]} >= sum);
        end
      end
    end
  end

  // first winner of a free beat, at position 0 in either half
  logic [NUM_QUEUES-1:0] request_first;
  logic [NUM_QUEUES-1:0] first;
  logic first_low;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      request_first[q] = head_valid[q][0] && head[q][0].sop &&
          (can_start[q][0][0] || can_start[q][0][1]) &&
          ((eligible[q][0] && credit_one[q][0]) || drop_ok[q]);
    end
  end

  assign first = busy ? '0 : pick(request_first, turn);
  assign first_low = (first & low_ready) != '0;

  // Second winner for the high half behind queue x, whose TLP ends in the low half: either the
  // TLP in progress (credit for the second alone, turn unchanged) or a first winner (credit
  // for both, turn moved past it). x's own candidate is its next TLP, at position 1.
  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] second_after_end;
  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] second_after_first;

  always_comb begin
    for (int x = 0; x < NUM_QUEUES; x++) begin
      logic [NUM_QUEUES-1:0] alone;
      logic [NUM_QUEUES-1:0] paired;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        int unsigned position;
        logic ready;
        position = (q == x) ? 1 : 0;
        ready = head_valid[q][position] && head[q][position].sop &&
            can_start[q][position][1] && (q != x || two_starts(q));
        alone[q] = ready && ((eligible[q][position] && credit_one[q][position]) || drop_ok[q]);
        paired[q] = ready && ((eligible[q][position] && credit_pair[x][q]) || drop_ok[q]);
      end
      second_after_end[x]   = pick(alone, turn);
      second_after_first[x] = pick(paired, after(turn, NUM_QUEUES'(1 << x)));
    end
  end

  // the beat: which queue and position fills each half
  logic [NUM_QUEUES-1:0] second;
  logic continues;
  logic ends_low;

  assign continues = busy && !current_eop;
  assign ends_low  = busy && current_eop;

  always_comb begin
    second = '0;
    for (int x = 0; x < NUM_QUEUES; x++) begin
      if (ends_low && current[x]) second = second_after_end[x];
      if (first_low && first[x] && head[x][0].eop) second = second_after_first[x];
    end
  end

  always_comb begin
    half_used = '0;
    half_queue = '0;
    half_position = '0;
    half_drop = '0;
    slot_start = '0;
    slot_queue = '0;
    slot_position = '0;
    slot_drop = '0;
    if (busy) begin
      half_used[0]  = 1'b1;
      half_queue[0] = current;
      half_drop[0]  = current_drop;
      if (continues) begin
        half_used[1] = 1'b1;
        half_queue[1] = current;
        half_position[1] = 1'b1;
        half_drop[1] = current_drop;
      end
    end else if (first != '0) begin
      if (first_low) begin
        half_used[0]  = 1'b1;
        half_queue[0] = first;
        half_drop[0]  = (first & drop_ok) != '0;
        slot_start[0] = 1'b1;
        slot_queue[0] = first;
        slot_drop[0]  = half_drop[0];
        if ((first & head_eop) == '0) begin
          half_used[1] = 1'b1;
          half_queue[1] = first;
          half_position[1] = 1'b1;
          half_drop[1] = half_drop[0];
        end
      end else begin
        half_used[1]  = 1'b1;
        half_queue[1] = first;
        half_drop[1]  = (first & drop_ok) != '0;
        slot_start[1] = 1'b1;
        slot_queue[1] = first;
        slot_drop[1]  = half_drop[1];
      end
    end
    if (second != '0) begin
      half_used[1] = 1'b1;
      half_queue[1] = second;
      half_position[1] = (second & half_queue[0]) != '0;
      half_drop[1] = (second & drop_ok) != '0;
      slot_start[1] = 1'b1;
      slot_queue[1] = second;
      slot_position[1] = half_position[1];
      slot_drop[1] = half_drop[1];
    end
  end

  // pops and starts per queue
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      pop_count[q] = 2'(half_used[0] && half_queue[0][q]) + 2'(half_used[1] && half_queue[1][q]);
      start_count[q] = 2'(slot_start[0] && slot_queue[0][q]) +
          2'(slot_start[1] && slot_queue[1][q]);
    end
  end

  // the halves, with their TLP's credit type
  beat_t [1:0] out_half;
  pfx_t [1:0] out_pfx;
  logic [1:0][1:0] out_cr_type;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      out_half[h] = '0;
      out_pfx[h] = '0;
      out_cr_type[h] = CR_P;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (half_queue[h][q]) begin
          out_half[h] = out_half[h] | head[q][half_position[h]];
          out_pfx[h] = out_pfx[h] | head_pfx[q][half_position[h]];
          out_cr_type[h] = out_cr_type[h] | queue_cr_type(q);
        end
      end
    end
  end

  // state
  logic [NUM_QUEUES-1:0] last_queue;
  logic last_drop;
  logic last_open;
  assign last_queue = half_used[1] ? half_queue[1] : half_queue[0];
  assign last_drop  = half_used[1] ? half_drop[1] : half_drop[0];
  assign last_open  = half_used[1] ? !out_half[1].eop : (half_used[0] && !out_half[0].eop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      current <= '0;
      current_drop <= 1'b0;
      turn <= '{class_mask: '1, lp_last: 1'b0, lc_last: 1'b0};
    end else begin
      busy <= last_open;
      if (last_open) begin
        current <= last_queue;
        current_drop <= last_drop;
      end
      // the first grant of the beat moves the turn before the second
      if (slot_start != '0) begin
        turn <= after(after(turn, slot_start[0] ? slot_queue[0] : '0),
                      slot_start[1] ? slot_queue[1] : '0);
      end
    end
  end

  assign dropping = (half_used[0] && half_drop[0]) || (half_used[1] && half_drop[1]);

  // Charges of the beat by type. Like the credits left below, the sums of every pair of starts
  // are formed before the grant, which only selects, because an adder behind the beat select
  // was the unit's slowest path.
  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0][SUM_W-1:0] pair_need;
  logic [NUM_CR_TYPES-1:0][1:0] charge_count;
  logic [NUM_CR_TYPES-1:0][SUM_W-1:0] charge_sum;

  always_comb begin
    for (int x = 0; x < NUM_QUEUES; x++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        int unsigned position;
        position = (q == x) ? 1 : 0;
        pair_need[x][q] = SUM_W'(head[x][0].need) + SUM_W'(head[q][position].need);
      end
    end
    for (int t = 0; t < NUM_CR_TYPES; t++) begin
      logic [1:0] charged;
      for (int h = 0; h < 2; h++) begin
        charged[h] = slot_start[h] && !slot_drop[h] &&
            queue_cr_type(queue_index(slot_queue[h])) == 2'(t);
      end
      charge_count[t] = 2'(charged[0]) + 2'(charged[1]);
      charge_sum[t]   = '0;
      for (int x = 0; x < NUM_QUEUES; x++) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (charged == 2'b11 && slot_queue[0][x] && slot_queue[1][q])
            charge_sum[t] = pair_need[x][q];
        end
        if (charged == 2'b01 && slot_queue[0][x]) charge_sum[t] = SUM_W'(head[x][0].need);
        if (charged == 2'b10 && slot_queue[1][x])
          charge_sum[t] = SUM_W'(head[x][slot_position[1]].need);
      end
    end
  end

  // Data credits free in the next cycle. What each start, and each pair of starts of one type,
  // would leave of the type's next count is formed before the grant is known, and the grant
  // only selects, as in the x8 arbiter.
  logic [NUM_QUEUES-1:0][1:0][CR_DATA_W:0] left_one;
  logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0][CR_DATA_W:0] left_pair;
  logic [NUM_CR_TYPES-1:0][CR_DATA_W:0] avail_next;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int p = 0; p < 2; p++) begin
        left_one[q][p] = tx.data_next[queue_cr_type(q)] - {1'b0, head[q][p].need};
      end
    end
    for (int x = 0; x < NUM_QUEUES; x++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        int unsigned position;
        position = (q == x) ? 1 : 0;
        left_pair[x][q] = left_one[x][0] - {1'b0, head[q][position].need};
      end
    end
    for (int t = 0; t < NUM_CR_TYPES; t++) begin
      logic [1:0] charged;
      logic [CR_DATA_W:0] left;
      for (int h = 0; h < 2; h++) begin
        charged[h] = slot_start[h] && !slot_drop[h] &&
            queue_cr_type(queue_index(slot_queue[h])) == 2'(t);
      end
      left = tx.data_next[t];
      for (int x = 0; x < NUM_QUEUES; x++) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (charged == 2'b11 && slot_queue[0][x] && slot_queue[1][q]) left = left_pair[x][q];
        end
        if (charged == 2'b01 && slot_queue[0][x]) left = left_one[x][0];
        if (charged == 2'b10 && slot_queue[1][x]) left = left_one[x][slot_position[1]];
      end
      avail_next[t] = left;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || tx.data_clear) begin
      avail <= '0;
    end else begin
      avail <= avail_next;
    end
  end

  assign tx.data_avail = avail;

  // output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx.valid <= '0;
      tx.sop <= '0;
      tx.eop <= '0;
      tx.nullify <= '0;
      tx.cr_type <= '0;
      tx.cr_data <= '0;
      tx.charge <= '0;
      tx.charge_data <= '0;
      tx.pfx <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        logic sent;
        sent = half_used[h] && !half_drop[h];
        tx.valid[h] <= sent;
        tx.sop[h] <= sent && out_half[h].sop;
        tx.eop[h] <= sent && out_half[h].eop;
        tx.nullify[h] <= sent && out_half[h].eop && out_half[h].bad;
        tx.cr_type[h] <= out_cr_type[h];
        tx.cr_data[h] <= out_half[h].need;
        tx.pfx[h] <= (sent && out_half[h].sop && out_pfx[h].present) ? out_pfx[h] : '0;
      end
      for (int t = 0; t < NUM_CR_TYPES; t++) begin
        tx.charge[t] <= charge_count[t];
        tx.charge_data[t] <= charge_sum[t];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      tx.data[h*DATA_W+:DATA_W] <= out_half[h].data;
      tx.dw_count[h*DW_CNT_W+:DW_CNT_W] <= out_half[h].dw_count;
    end
  end

endmodule
