// TX arbitration of one port. In every beat that no TLP holds whole, the eligible queue heads
// that have a header credit and the whole TLP's data credits compete round robin among posted
// (FP and LP alternating), non-posted and completions (FC and LC alternating). A head without
// credit is skipped. The winner holds the port until its last beat and its beats go through
// the output register onto nk_tx_if. With two lanes each beat is filled half by half: a TLP in
// progress takes the halves it still needs, and the half freed by its end, or behind a first
// winner that ends in the low half, takes a second start, picked for every possible first
// winner in parallel and then selected. The data credits free for a grant are kept in a
// register, formed a cycle ahead from TX framing's next count less the charges granted in that
// cycle, so the credit check starts from registers and compares only. The link input arrives
// late, so the winners are picked both for the link up and for the link down, where only drops
// compete, and link_up selects between them.
module nk_egress_arb
  import nk_pkg::*;
  import nk_egress_pkg::*;
#(
    parameter  int unsigned LANES = 1,
    localparam int unsigned CNT_W = $clog2(LANES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic [NUM_QUEUES-1:0][LANES-1:0] head_valid,
    input beat_t [NUM_QUEUES-1:0][LANES-1:0] head,
    input pfx_t [NUM_QUEUES-1:0][LANES-1:0] head_pfx,
    // [queue][position][output half], two lanes only
    input logic [NUM_QUEUES-1:0][LANES-1:0][LANES-1:0] can_start,
    input logic [NUM_QUEUES-1:0][LANES-1:0] eligible,
    // heads that may be dropped with the link up and with it down
    input logic [NUM_QUEUES-1:0] drop_ok,
    input logic [NUM_QUEUES-1:0] drop_ok_down,
    output logic [NUM_QUEUES-1:0][CNT_W-1:0] pop,
    output logic [NUM_QUEUES-1:0][CNT_W-1:0] start,
    // the TLP that starts in each half, and the queue and position that fill each half
    output logic [LANES-1:0] slot_start,
    output logic [LANES-1:0][NUM_QUEUES-1:0] slot_queue,
    output logic [LANES-1:0] slot_position,
    output logic [LANES-1:0] slot_drop,
    output logic [LANES-1:0] half_used,
    output logic [LANES-1:0][NUM_QUEUES-1:0] half_queue,
    output logic [LANES-1:0] half_position,
    output logic [LANES-1:0] half_drop,
    output logic dropping,
    nk_tx_if.queue tx
);

  localparam int unsigned CLS_P = 0;
  localparam int unsigned CLS_NP = 1;
  localparam int unsigned CLS_CPL = 2;
  localparam int unsigned NUM_CLASSES = 3;
  localparam int unsigned NUM_CR_TYPES = 3;
  localparam int unsigned CHARGE_W = $clog2(LANES + 1);
  localparam int unsigned CHARGE_DATA_W = CR_DATA_W + LANES - 1;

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

  // round robin state
  typedef struct packed {
    logic [NUM_CLASSES-1:0] class_mask;
    logic lp_last;
    logic lc_last;
  } turn_t;

  // The class round robin and the turn within a class give one order over the five queues.
  // The credit check is late, and this way it reaches the beat select through a single term
  // per queue.
  function automatic logic [NUM_QUEUES-1:0] pick(input logic [NUM_QUEUES-1:0] requests,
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
          // classes above the last grant first, then by index
          r_first = (state.class_mask[r_class] != state.class_mask[q_class]) ?
              state.class_mask[r_class] : (r_class < q_class);
        end else if (q_class == CLS_P) begin
          r_first = (r == Q_LP) ? !state.lp_last : state.lp_last;
        end else begin
          r_first = (r == Q_LC) ? !state.lc_last : state.lc_last;
        end
        blocked |= requests[r] && r_first;
      end
      grant[q] = requests[q] && !blocked;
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

  logic busy;
  logic [NUM_QUEUES-1:0] current;
  logic current_drop;
  logic [NUM_CLASSES-1:0] class_mask;
  logic lp_last;
  logic lc_last;
  turn_t turn;
  logic [NUM_CR_TYPES-1:0][CR_DATA_W:0] avail;

  assign turn = '{class_mask: class_mask, lp_last: lp_last, lc_last: lc_last};

  // head flags gathered by queue
  logic [NUM_QUEUES-1:0] low_valid;
  logic [NUM_QUEUES-1:0] low_ready;
  logic [NUM_QUEUES-1:0] head_eop;
  logic current_eop;

  always_comb begin
    current_eop = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      low_valid[q] = head_valid[q][0];
      low_ready[q] = can_start[q][0][0];
      head_eop[q]  = head[q][0].eop;
      current_eop |= current[q] && head[q][0].eop;
    end
  end

  // credit check: one header and all data credits of the TLP at each position
  logic [NUM_QUEUES-1:0][LANES-1:0] credit_one;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [1:0] t;
      t = queue_cr_type(q);
      for (int p = 0; p < LANES; p++) begin
        credit_one[q][p] = tx.hdr_ok[t][0] &&
            (tx.data_inf[t] || avail[t] >= {1'b0, head[q][p].need});
      end
    end
  end

  // first winner of a free beat, at position 0 in either half
  /* verilator lint_off UNUSEDSIGNAL */
  /* slang lint_off unused-but-set-variable */
  // the requests as the link state makes them, which the proofs read
  logic [NUM_QUEUES-1:0] request;
  /* slang lint_on unused-but-set-variable */
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_QUEUES-1:0] request_up;
  logic [NUM_QUEUES-1:0] request_down;
  logic [NUM_QUEUES-1:0] first_up;
  logic [NUM_QUEUES-1:0] first_down;
  logic [NUM_QUEUES-1:0] first;
  logic [NUM_QUEUES-1:0] drop_now;
  logic first_low;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic ready;
      ready = head_valid[q][0] && (LANES == 1 || (head[q][0].sop && can_start[q][0] != '0));
      request_up[q] = ready && ((eligible[q][0] && credit_one[q][0]) || drop_ok[q]);
      request_down[q] = ready && drop_ok_down[q];
    end
  end

  assign request = link_up ? request_up : request_down;
  assign drop_now = link_up ? drop_ok : drop_ok_down;
  assign first_up = busy ? '0 : pick(request_up, turn);
  assign first_down = busy ? '0 : pick(request_down, turn);
  assign first = link_up ? first_up : first_down;
  assign first_low = LANES == 1 || (first & low_ready) != '0;

  // second start, from the two-lane part below
  logic [NUM_QUEUES-1:0] second;
  logic second_position;
  logic continues;

  assign continues = busy && !current_eop;

  // The beat: which queue and position fills each half. With one lane a TLP in progress
  // waits for a cut-through beat that has not arrived.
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
      half_queue[0] = (LANES > 1) ? current : current & low_valid;
      half_used[0]  = LANES > 1 || half_queue[0] != '0;
      half_drop[0]  = current_drop;
      for (int h = 1; h < LANES; h++) begin
        if (continues) begin
          half_used[h] = 1'b1;
          half_queue[h] = current;
          half_position[h] = 1'b1;
          half_drop[h] = current_drop;
        end
      end
    end else if (first != '0) begin
      if (first_low) begin
        half_used[0]  = 1'b1;
        half_queue[0] = first;
        half_drop[0]  = (first & drop_now) != '0;
        slot_start[0] = 1'b1;
        slot_queue[0] = first;
        slot_drop[0]  = half_drop[0];
        for (int h = 1; h < LANES; h++) begin
          if ((first & head_eop) == '0) begin
            half_used[h] = 1'b1;
            half_queue[h] = first;
            half_position[h] = 1'b1;
            half_drop[h] = half_drop[0];
          end
        end
      end else begin
        for (int h = 1; h < LANES; h++) begin
          half_used[h]  = 1'b1;
          half_queue[h] = first;
          half_drop[h]  = (first & drop_now) != '0;
          slot_start[h] = 1'b1;
          slot_queue[h] = first;
          slot_drop[h]  = half_drop[h];
        end
      end
    end
    for (int h = 1; h < LANES; h++) begin
      if (second != '0) begin
        half_used[h] = 1'b1;
        half_queue[h] = second;
        half_position[h] = second_position;
        half_drop[h] = (second & drop_now) != '0;
        slot_start[h] = 1'b1;
        slot_queue[h] = second;
        slot_position[h] = second_position;
        slot_drop[h] = half_drop[h];
      end
    end
  end

  // pops and starts per queue
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      pop[q]   = '0;
      start[q] = '0;
      for (int h = 0; h < LANES; h++) begin
        pop[q] += CNT_W'(half_used[h] && half_queue[h][q]);
        start[q] += CNT_W'(slot_start[h] && slot_queue[h][q]);
      end
    end
  end

  always_comb begin
    dropping = busy ? current_drop : half_used[0] && half_drop[0];
    for (int h = 1; h < LANES; h++) dropping |= half_used[h] && half_drop[h];
  end

  // the halves, with their TLP's credit type
  beat_t [LANES-1:0] out_half;
  pfx_t [LANES-1:0] out_pfx;
  logic [LANES-1:0][1:0] out_cr_type;

  always_comb begin
    for (int h = 0; h < LANES; h++) begin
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

  always_comb begin
    last_queue = half_queue[0];
    last_drop  = half_drop[0];
    last_open  = half_used[0] && !out_half[0].eop;
    for (int h = 1; h < LANES; h++) begin
      if (half_used[h]) begin
        last_queue = half_queue[h];
        last_drop  = half_drop[h];
        last_open  = !out_half[h].eop;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      current <= '0;
      current_drop <= 1'b0;
      class_mask <= '1;
      lp_last <= 1'b0;
      lc_last <= 1'b0;
    end else begin
      if (half_used != '0) busy <= last_open;
      if (slot_start != '0 || (LANES > 1 && last_open)) begin
        current <= last_queue;
        current_drop <= last_drop;
      end
      // the first grant of the beat moves the turn before the second
      if (slot_start != '0) begin
        turn_t next;
        next = turn;
        for (int h = 0; h < LANES; h++) next = after(next, slot_start[h] ? slot_queue[h] : '0);
        class_mask <= next.class_mask;
        lp_last <= next.lp_last;
        lc_last <= next.lc_last;
      end
    end
  end

  // What each start would leave of its type's next count is formed before the grant is known,
  // and the grant only selects, so the late part of the cycle goes through no subtraction.
  logic [NUM_QUEUES-1:0][LANES-1:0][CR_DATA_W:0] left_one;
  logic [NUM_CR_TYPES-1:0][CHARGE_W-1:0] out_charge;
  logic [NUM_CR_TYPES-1:0][CHARGE_DATA_W-1:0] charge_need;
  logic [NUM_CR_TYPES-1:0][CR_DATA_W:0] avail_next;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int p = 0; p < LANES; p++) begin
        left_one[q][p] = tx.data_next[queue_cr_type(q)] - {1'b0, head[q][p].need};
      end
    end
  end

  if (LANES == 1) begin : g_one_start
    assign second = '0;
    assign second_position = 1'b0;

    // Charge of each queue, taken from the grant itself and not from the beat select, whose
    // select drives the whole data path. A TLP that holds the port never shows sop, and the
    // winner is dropping exactly when its own drop flag is set.
    logic [NUM_QUEUES-1:0] charge_by;

    always_comb begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        charge_by[q] = head[q][0].sop && (busy ? current[q] && head_valid[q][0] && !current_drop :
            first[q] && !drop_now[q]);
      end
      for (int t = 0; t < NUM_CR_TYPES; t++) begin
        logic charged;
        logic [CR_DATA_W:0] left;
        charged = 1'b0;
        charge_need[t] = '0;
        left = '0;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (queue_cr_type(q) == 2'(t)) begin
            charged |= charge_by[q];
            charge_need[t] |= charge_by[q] ? head[q][0].need : '0;
            left |= charge_by[q] ? left_one[q][0] : '0;
          end
        end
        out_charge[t] = charged;
        avail_next[t] = charged ? left : tx.data_next[t];
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    /* slang lint_off unused-but-set-variable */
    logic unused_start;
    assign unused_start = (^can_start) ^ continues ^ (^low_ready);
    /* slang lint_on unused-but-set-variable */
    /* verilator lint_on UNUSEDSIGNAL */

  end else begin : g_two_starts
    localparam int unsigned SUM_W = CR_DATA_W + 1;

    // only FP and FC start two TLPs of their own in a beat
    function automatic logic two_starts(input int unsigned q);
      return q == Q_FP || q == Q_FC;
    endfunction

    // credit for a second TLP beside a first of x of the same type ([x][q])
    logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] credit_pair;

    always_comb begin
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

    // Second winner for the high half behind queue x, whose TLP ends in the low half: either
    // the TLP in progress (credit for the second alone, turn unchanged) or a first winner
    // (credit for both, turn moved past it). x's own candidate is its next TLP, at position 1.
    // With the link down only drops compete, alone or paired alike.
    logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] second_after_end;
    logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] second_after_first;
    logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] drop_after_end;
    logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0] drop_after_first;

    always_comb begin
      for (int x = 0; x < NUM_QUEUES; x++) begin
        logic [NUM_QUEUES-1:0] alone;
        logic [NUM_QUEUES-1:0] paired;
        logic [NUM_QUEUES-1:0] dropped;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          int unsigned position;
          logic ready;
          position = (q == x) ? 1 : 0;
          ready = head_valid[q][position] && head[q][position].sop &&
              can_start[q][position][1] && (q != x || two_starts(q));
          alone[q] = ready && ((eligible[q][position] && credit_one[q][position]) || drop_ok[q]);
          paired[q] = ready && ((eligible[q][position] && credit_pair[x][q]) || drop_ok[q]);
          dropped[q] = ready && drop_ok_down[q];
        end
        second_after_end[x]   = pick(alone, turn);
        second_after_first[x] = pick(paired, after(turn, NUM_QUEUES'(1 << x)));
        drop_after_end[x]     = pick(dropped, turn);
        drop_after_first[x]   = pick(dropped, after(turn, NUM_QUEUES'(1 << x)));
      end
    end

    logic [NUM_QUEUES-1:0] second_up;
    logic [NUM_QUEUES-1:0] second_down;

    always_comb begin
      logic low_up;
      logic low_down;
      low_up = (first_up & low_ready) != '0;
      low_down = (first_down & low_ready) != '0;
      second_up = '0;
      second_down = '0;
      for (int x = 0; x < NUM_QUEUES; x++) begin
        if (busy && current_eop && current[x]) begin
          second_up   = second_after_end[x];
          second_down = drop_after_end[x];
        end
        if (low_up && first_up[x] && head[x][0].eop) second_up = second_after_first[x];
        if (low_down && first_down[x] && head[x][0].eop) second_down = drop_after_first[x];
      end
    end

    assign second = link_up ? second_up : second_down;

    // the second is at position 1 when its queue also fills the low half
    assign second_position = (second & (busy ? current : first)) != '0;

    // Charges of the beat by type. The sums of every pair of starts, and what each would leave
    // of the next count, are formed before the grant, which only selects, because an adder
    // behind the beat select was the unit's slowest path.
    function automatic int unsigned queue_index(input logic [NUM_QUEUES-1:0] onehot);
      int unsigned index;
      index = 0;
      for (int q = 0; q < NUM_QUEUES; q++) if (onehot[q]) index = q;
      return index;
    endfunction

    logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0][  SUM_W-1:0] pair_need;
    logic [NUM_QUEUES-1:0][NUM_QUEUES-1:0][CR_DATA_W:0] left_pair;

    always_comb begin
      for (int x = 0; x < NUM_QUEUES; x++) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          int unsigned position;
          position = (q == x) ? 1 : 0;
          pair_need[x][q] = SUM_W'(head[x][0].need) + SUM_W'(head[q][position].need);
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
        out_charge[t] = 2'(charged[0]) + 2'(charged[1]);
        charge_need[t] = '0;
        left = tx.data_next[t];
        for (int x = 0; x < NUM_QUEUES; x++) begin
          for (int q = 0; q < NUM_QUEUES; q++) begin
            if (charged == 2'b11 && slot_queue[0][x] && slot_queue[1][q]) begin
              charge_need[t] = pair_need[x][q];
              left = left_pair[x][q];
            end
          end
          if (charged == 2'b01 && slot_queue[0][x]) begin
            charge_need[t] = SUM_W'(head[x][0].need);
            left = left_one[x][0];
          end
          if (charged == 2'b10 && slot_queue[1][x]) begin
            charge_need[t] = SUM_W'(head[x][slot_position[1]].need);
            left = left_one[x][slot_position[1]];
          end
        end
        avail_next[t] = left;
      end
    end
  end

  // With the link down nothing is charged, since no header credit is free, so the clear
  // can come last.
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
      for (int h = 0; h < LANES; h++) begin
        logic sent;
        sent = half_used[h] && !half_drop[h];
        tx.valid[h] <= sent;
        tx.sop[h] <= sent && out_half[h].sop;
        tx.eop[h] <= sent && out_half[h].eop;
        tx.nullify[h] <= sent && out_half[h].eop && out_half[h].bad;
        tx.cr_type[h] <= out_cr_type[h];
        tx.cr_data[h] <= out_half[h].need;
        // zero on every half but the first of a sent TLP that has a prefix
        tx.pfx[h] <= (sent && out_half[h].sop && out_pfx[h].present) ? out_pfx[h] : '0;
      end
      tx.charge <= out_charge;
      tx.charge_data <= charge_need;
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < LANES; h++) begin
      tx.data[h*DATA_W+:DATA_W] <= out_half[h].data;
      tx.dw_count[h*DW_CNT_W+:DW_CNT_W] <= out_half[h].dw_count;
    end
  end

endmodule
