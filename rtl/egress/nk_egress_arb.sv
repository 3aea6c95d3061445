// TX arbitration of one port. Every cycle in which no TLP holds the port, the eligible
// queue heads that have one header credit and the whole TLP's data credits compete round
// robin among posted (FP and LP alternating), non-posted and completions (FC and LC
// alternating). A head without credit is skipped. The winner holds the port until its last
// beat, one beat per cycle, and its beats go through the output register onto nk_tx_if.
module nk_egress_arb
  import nk_egress_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_QUEUES-1:0] head_valid,
    input logic [NUM_QUEUES-1:0] eligible,
    input logic [NUM_QUEUES-1:0] drop_ok,
    input beat_t [NUM_QUEUES-1:0] head,
    output logic [NUM_QUEUES-1:0] pop,
    output logic [NUM_QUEUES-1:0] start,
    output logic dropping,
    nk_tx_if.queue tx
);

  localparam int unsigned CLS_P = 0;
  localparam int unsigned CLS_NP = 1;
  localparam int unsigned CLS_CPL = 2;

  function automatic logic [1:0] queue_cr_type(input int unsigned q);
    case (q)
      Q_FP, Q_LP: return CR_P;
      Q_NP: return CR_NP;
      default: return CR_CPL;
    endcase
  endfunction

  logic [NUM_QUEUES-1:0] credit_ok;
  logic [NUM_QUEUES-1:0] request;
  logic [NUM_QUEUES-1:0] choice;
  logic [2:0] class_request;
  logic [2:0] class_grant;
  logic lp_last;
  logic lc_last;
  logic busy;
  logic current_drop;
  logic [NUM_QUEUES-1:0] current;
  logic granting;
  logic [NUM_QUEUES-1:0] send;
  beat_t out_beat;
  logic [1:0] out_cr_type;

  // credit check: one header and all data credits of the TLP
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [1:0] cr_type;
      cr_type = queue_cr_type(q);
      credit_ok[q] = tx.hdr_ok[cr_type] &&
          (tx.data_inf[cr_type] || tx.data_avail[cr_type] >= {1'b0, head[q].need});
    end
  end

  assign request = head_valid & ((eligible & credit_ok) | drop_ok);

  // within a class, the queue that did not win last time goes first
  assign class_request[CLS_P] = request[Q_FP] || request[Q_LP];
  assign class_request[CLS_NP] = request[Q_NP];
  assign class_request[CLS_CPL] = request[Q_FC] || request[Q_LC];

  always_comb begin
    choice = '0;
    if (request[Q_LP] && (!request[Q_FP] || !lp_last)) choice[Q_LP] = 1'b1;
    else choice[Q_FP] = request[Q_FP];
    choice[Q_NP] = request[Q_NP];
    if (request[Q_LC] && (!request[Q_FC] || !lc_last)) choice[Q_LC] = 1'b1;
    else choice[Q_FC] = request[Q_FC];
  end

  nk_rr_arb #(
      .N(3)
  ) u_class_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(busy ? 3'b000 : class_request),
      .advance(1'b1),
      .grant(class_grant)
  );

  assign granting = !busy && class_request != '0;

  always_comb begin
    start = '0;
    if (!busy) begin
      start[Q_FP] = class_grant[CLS_P] && choice[Q_FP];
      start[Q_LP] = class_grant[CLS_P] && choice[Q_LP];
      start[Q_NP] = class_grant[CLS_NP];
      start[Q_FC] = class_grant[CLS_CPL] && choice[Q_FC];
      start[Q_LC] = class_grant[CLS_CPL] && choice[Q_LC];
    end
  end

  // the TLP in progress moves one beat per cycle
  assign send = busy ? (current & head_valid) : start;
  assign pop = send;
  assign dropping = busy ? current_drop : (start & drop_ok) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      current_drop <= 1'b0;
      current <= '0;
      lp_last <= 1'b0;
      lc_last <= 1'b0;
    end else begin
      if (granting) begin
        busy <= !out_beat.eop;
        current_drop <= (start & drop_ok) != '0;
        current <= start;
        if (start[Q_FP] || start[Q_LP]) lp_last <= start[Q_LP];
        if (start[Q_FC] || start[Q_LC]) lc_last <= start[Q_LC];
      end else if (busy && send != '0 && out_beat.eop) begin
        busy <= 1'b0;
      end
    end
  end

  // beat and credit type of the sending queue
  always_comb begin
    out_beat = '0;
    out_cr_type = CR_P;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (send[q]) begin
        out_beat = out_beat | head[q];
        out_cr_type = out_cr_type | queue_cr_type(q);
      end
    end
  end

  // output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx.valid <= 1'b0;
      tx.sop <= 1'b0;
      tx.eop <= 1'b0;
      tx.nullify <= 1'b0;
      tx.cr_type <= CR_P;
      tx.cr_data <= '0;
    end else begin
      tx.valid <= send != '0 && !dropping;
      tx.sop <= send != '0 && !dropping && out_beat.sop;
      tx.eop <= send != '0 && !dropping && out_beat.eop;
      tx.nullify <= send != '0 && !dropping && out_beat.eop && out_beat.bad;
      tx.cr_type <= out_cr_type;
      tx.cr_data <= out_beat.need;
    end
  end

  always_ff @(posedge clk) begin
    tx.data <= out_beat.data;
    tx.dw_count <= out_beat.dw_count;
  end

endmodule
