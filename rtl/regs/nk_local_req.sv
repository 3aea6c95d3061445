// Completions made by the bridge for one RX port. Requests answered locally (up to one per
// lane and cycle) are held for one cycle so that a register read's data can join them, then
// queued in arrival order, lane 0 first. The queue head shares the LC write port round robin
// with the non-posted tracker's timeout requests and the reads refused by an egress flush,
// and every completion written from the queue releases one NP header credit. When the side
// enters containment, the requests queued at that moment are dropped with their credits.
module nk_local_req
  import nk_pkg::*;
#(
    parameter int unsigned LANES = 1
) (
    input logic clk,
    input logic rst_n,
    nk_lreq_if.dst lreq,
    input logic [LANES-1:0][63:0] reg_rdata,
    nk_tmo_if.dst tmo,
    nk_refuse_if.dst refuse,
    input logic contained,
    // only bdf is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_side_t cfg_own,
    /* verilator lint_on UNUSEDSIGNAL */
    nk_lcwr_if.src lc,
    output cr_rel_t cr_rel,
    output logic flush_busy
);

  localparam logic [4:0] TYPE_FETCHADD = 5'h0C;
  localparam logic [4:0] TYPE_SWAP = 5'h0D;
  localparam logic [4:0] TYPE_CAS = 5'h0E;

  // The queue has one bank of LOCAL_REQ_ENTRIES per lane, filled and emptied in turn, so two
  // entries can go in or out in one cycle and each bank stays a small flop array.
  localparam int unsigned CAPACITY = LANES * LOCAL_REQ_ENTRIES;
  localparam int unsigned COUNT_W = $clog2(CAPACITY + 1);
  localparam int unsigned MOVE_W = $clog2(LANES + 1);

  // an interface built for another lane count would drop requests without a word
  if (lreq.LANES != LANES) begin : g_lreq_lanes
    $error("nk_local_req: lreq carries %0d lanes, LANES is %0d", lreq.LANES, LANES);
  end

  typedef struct packed {
    logic with_data;
    logic [2:0] status;
    logic [15:0] req_id;
    logic [PCIE_TAG_W-1:0] tag;
    logic [2:0] tc;
    logic [2:0] attr;
    logic [11:0] byte_count;
    logic [6:0] lower_addr;
    logic [1:0] data_dw;
  } cpl_fields_t;

  typedef struct packed {
    cpl_fields_t fields;
    logic [63:0] data;
  } entry_t;

  // byte enable helpers
  function automatic logic [1:0] first_enabled(input logic [3:0] be);
    casez (be)
      4'b???1: return 2'd0;
      4'b??10: return 2'd1;
      4'b?100: return 2'd2;
      4'b1000: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic [1:0] last_enabled(input logic [3:0] be);
    casez (be)
      4'b1???: return 2'd3;
      4'b01??: return 2'd2;
      4'b001?: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic memory_read(input logic [7:0] fmt_type);
    return fmt_type == FT_MRD32 || fmt_type == FT_MRD64 || fmt_type == FT_MRDLK32 ||
        fmt_type == FT_MRDLK64;
  endfunction

  // byte count of a request's whole answer; 12-bit arithmetic wraps 4096 to 0 as in the field
  function automatic logic [11:0] request_byte_count(
      input logic [7:0] fmt_type, input logic [9:0] length, input logic [3:0] first_be,
      input logic [3:0] last_be);
    logic [11:0] bytes;
    bytes = {length, 2'b00};
    if (memory_read(fmt_type)) begin
      if (length == 10'd1) begin
        if (first_be == 4'h0) return 12'd1;
        return 12'(last_enabled(first_be)) - 12'(first_enabled(first_be)) + 12'd1;
      end
      return bytes - 12'(first_enabled(first_be)) - (12'd3 - 12'(last_enabled(last_be)));
    end
    if (fmt_type[6] && fmt_type[4:0] == TYPE_CAS) return {1'b0, length, 1'b0};
    if (fmt_type[6] && (fmt_type[4:0] == TYPE_FETCHADD || fmt_type[4:0] == TYPE_SWAP)) begin
      return bytes;
    end
    return 12'd4;
  endfunction

  function automatic logic [6:0] request_lower_addr(
      input logic [7:0] fmt_type, input logic [6:2] addr, input logic [3:0] first_be);
    if (!memory_read(fmt_type)) return 7'd0;
    return {addr, first_enabled(first_be)};
  endfunction

  // capture stage, waiting one cycle for register read data
  logic [LANES-1:0] stage_valid;
  cpl_fields_t [LANES-1:0] stage_fields;
  logic [LANES-1:0] stage_upper_dw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_fields <= '0;
      stage_upper_dw <= '0;
    end else begin
      stage_valid <= lreq.valid;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lreq.valid[lane]) begin
          stage_fields[lane].with_data <= lreq.reg_read[lane];
          stage_fields[lane].status <= lreq.reg_read[lane] ? CPL_SC : lreq.status[lane];
          stage_fields[lane].req_id <= lreq.hdr[lane].req_id;
          stage_fields[lane].tag <= lreq.hdr[lane].tag;
          stage_fields[lane].tc <= lreq.hdr[lane].tc;
          stage_fields[lane].attr <= lreq.hdr[lane].attr;
          stage_fields[lane].byte_count <= request_byte_count(
              lreq.hdr[lane].fmt_type,
              lreq.hdr[lane].length,
              lreq.hdr[lane].first_be,
              lreq.hdr[lane].last_be
          );
          stage_fields[lane].lower_addr <= request_lower_addr(
              lreq.hdr[lane].fmt_type, lreq.hdr[lane].addr[6:2], lreq.hdr[lane].first_be
          );
          stage_fields[lane].data_dw <= !lreq.reg_read[lane] ? 2'd0 :
              (lreq.hdr[lane].length == 10'd2) ? 2'd2 : 2'd1;
          stage_upper_dw[lane] <= lreq.hdr[lane].addr[2];
        end
      end
    end
  end

  // request queue
  entry_t [LANES-1:0] stage_entry;
  entry_t head;
  logic queue_empty;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COUNT_W-1:0] queue_count;
  logic [MOVE_W-1:0] push_count;
  logic [MOVE_W-1:0] pop_count;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic pop;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      stage_entry[lane].fields = stage_fields[lane];
      case (stage_fields[lane].data_dw)
        2'd2: stage_entry[lane].data = reg_rdata[lane];
        2'd1: begin
          stage_entry[lane].data = {
            32'd0, stage_upper_dw[lane] ? reg_rdata[lane][63:32] : reg_rdata[lane][31:0]
          };
        end
        default: stage_entry[lane].data = '0;
      endcase
    end
  end

  // Banks in turn. The first entry of a cycle goes to the write bank and a second one to the
  // other, and pops take the read bank first in the same way.
  logic [LANES-1:0] bank_push;
  entry_t [LANES-1:0] bank_push_entry;
  logic [LANES-1:0] bank_pop;
  entry_t [LANES-1:0] bank_head;
  logic [LANES-1:0] bank_empty;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] bank_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0][$clog2(LOCAL_REQ_ENTRIES+1)-1:0] bank_count;

  always_comb begin
    push_count = '0;
    for (int lane = 0; lane < LANES; lane++) push_count += MOVE_W'(stage_valid[lane]);
  end

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    nk_fifo #(
        .WIDTH($bits(entry_t)),
        .DEPTH(LOCAL_REQ_ENTRIES)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push(bank_push[bank]),
        .push_data(bank_push_entry[bank]),
        .pop(bank_pop[bank]),
        .head(bank_head[bank]),
        .empty(bank_empty[bank]),
        .full(bank_full[bank]),
        .count(bank_count[bank])
    );
  end

  if (LANES == 1) begin : g_one_bank
    assign bank_push[0] = stage_valid[0];
    assign bank_push_entry[0] = stage_entry[0];
    assign bank_pop[0] = pop_count != '0;
    assign head = bank_head[0];
    assign queue_empty = bank_empty[0];
  end else begin : g_two_banks
    logic write_bank;
    logic read_bank;

    always_comb begin
      bank_push = '0;
      bank_push_entry = '0;
      bank_pop = '0;
      bank_push[write_bank] = push_count != '0;
      bank_push_entry[write_bank] = stage_valid[0] ? stage_entry[0] : stage_entry[LANES-1];
      bank_push[!write_bank] = push_count == MOVE_W'(2);
      bank_push_entry[!write_bank] = stage_entry[LANES-1];
      bank_pop[read_bank] = pop_count != '0;
      bank_pop[!read_bank] = pop_count == MOVE_W'(2);
    end

    assign head = bank_head[read_bank];
    assign queue_empty = bank_empty[read_bank];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_bank <= 1'b0;
        read_bank  <= 1'b0;
      end else begin
        write_bank <= write_bank ^ (push_count == MOVE_W'(1));
        read_bank  <= read_bank ^ (pop_count == MOVE_W'(1));
      end
    end
  end

  always_comb begin
    queue_count = '0;
    for (int bank = 0; bank < LANES; bank++) queue_count += COUNT_W'(bank_count[bank]);
  end

  assign queue_full = queue_count == COUNT_W'(CAPACITY);

  // Requests queued when containment begins are dropped from the head, one a cycle per lane.
  // Those that arrive later are register accesses of the side itself and are answered.
  logic contained_q;
  logic [$bits(queue_count)-1:0] discard_count;
  logic discard;
  logic [MOVE_W-1:0] discard_pops;

  assign discard = discard_count != '0;
  assign discard_pops = (discard_count >= COUNT_W'(LANES)) ? MOVE_W'(LANES) : MOVE_W'(discard_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contained_q   <= 1'b0;
      discard_count <= '0;
    end else begin
      contained_q <= contained;
      if (contained && !contained_q) begin
        discard_count <= queue_count + COUNT_W'(push_count) - COUNT_W'(pop_count);
      end else if (discard) begin
        discard_count <= discard_count - COUNT_W'(discard_pops);
      end
    end
  end

  assign flush_busy = discard;

  // The queue takes turns with timeouts and refusals, a refusal going only in a turn that no
  // timeout wants.
  logic out_free;
  logic queue_ready;
  logic side_turn;
  logic take_queue;
  logic take_timeout;
  logic take_refuse;
  logic timeout_turn;
  cpl_fields_t timeout_fields;
  cpl_fields_t out_fields;
  logic [63:0] out_data;
  logic out_from_queue;

  // timeout requests are refused until the first cycle after reset
  logic running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // refused reads wait in one register for their turn
  logic refuse_held;
  cpl_fields_t refuse_fields;

  assign refuse.ready = !refuse_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refuse_held   <= 1'b0;
      refuse_fields <= '0;
    end else begin
      if (refuse.valid && refuse.ready) begin
        logic [7:0] fmt_type;
        logic [9:0] length;
        logic [3:0] first_be;
        logic [3:0] last_be;
        logic [6:2] addr;
        fmt_type = refuse.hdr[31:24];
        length = refuse.hdr[9:0];
        first_be = refuse.hdr[35:32];
        last_be = refuse.hdr[39:36];
        addr = refuse.hdr[29] ? refuse.hdr[102:98] : refuse.hdr[70:66];
        refuse_held <= 1'b1;
        refuse_fields.with_data <= 1'b0;
        refuse_fields.status <= CPL_UR;
        refuse_fields.req_id <= refuse.orig_req_id;
        refuse_fields.tag <= refuse.orig_tag;
        refuse_fields.tc <= refuse.hdr[22:20];
        refuse_fields.attr <= {refuse.hdr[18], refuse.hdr[13:12]};
        refuse_fields.byte_count <= request_byte_count(fmt_type, length, first_be, last_be);
        refuse_fields.lower_addr <= request_lower_addr(fmt_type, addr, first_be);
        refuse_fields.data_dw <= 2'd0;
      end else if (take_refuse) begin
        refuse_held <= 1'b0;
      end
    end
  end

  assign out_free = !lc.valid || lc.ready;
  assign queue_ready = !queue_empty && !discard;
  assign side_turn = running && out_free && (!queue_ready || timeout_turn);
  assign tmo.ready = side_turn;
  assign take_timeout = tmo.ready && tmo.valid;
  assign take_refuse = side_turn && !tmo.valid && refuse_held;
  assign take_queue = out_free && queue_ready && (!timeout_turn || (!tmo.valid && !refuse_held));
  assign pop = take_queue || discard;
  assign pop_count = discard ? discard_pops : MOVE_W'(take_queue);

  always_comb begin
    timeout_fields = '0;
    timeout_fields.with_data = 1'b0;
    timeout_fields.status = CPL_CA;
    timeout_fields.req_id = tmo.req_id;
    timeout_fields.tag = tmo.tag;
    timeout_fields.tc = tmo.tc;
    timeout_fields.attr = tmo.attr;
    timeout_fields.byte_count = tmo.byte_count[11:0];
    timeout_fields.lower_addr = tmo.lower_addr;
    timeout_fields.data_dw = 2'd0;
    out_fields = take_timeout ? timeout_fields : take_refuse ? refuse_fields : head.fields;
    out_data = take_queue ? head.data : 64'd0;
  end

  function automatic logic [HDR_W-1:0] completion_header(input cpl_fields_t fields,
                                                         input logic [15:0] completer);
    logic [3:0][31:0] dw;
    dw[0] = {
      fields.with_data ? FT_CPLD : FT_CPL,
      fields.tag[9],
      fields.tc,
      fields.tag[8],
      fields.attr[2],
      4'b0000,
      fields.attr[1:0],
      2'b00,
      8'd0,
      fields.data_dw
    };
    dw[1] = {completer, fields.status, 1'b0, fields.byte_count};
    dw[2] = {fields.req_id, fields.tag[7:0], 1'b0, fields.lower_addr};
    dw[3] = 32'd0;
    return dw;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lc.valid <= 1'b0;
      lc.hdr <= '0;
      lc.data <= '0;
      lc.data_dw <= '0;
      out_from_queue <= 1'b0;
      timeout_turn <= 1'b0;
    end else begin
      if (out_free) begin
        lc.valid <= take_queue || take_timeout || take_refuse;
        out_from_queue <= take_queue;
        if (take_queue || take_timeout || take_refuse) begin
          lc.hdr <= completion_header(out_fields, cfg_own.bdf);
          lc.data <= out_data;
          lc.data_dw <= out_fields.data_dw;
        end
      end
      if (take_queue) timeout_turn <= 1'b1;
      else if (take_timeout || take_refuse) timeout_turn <= 1'b0;
    end
  end

  // NP header credit back when a queued completion leaves or a queued request is dropped;
  // a refused read gave its credit back when it left NP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cr_rel <= CR_REL_NONE;
    end else begin
      cr_rel <= CR_REL_NONE;
      cr_rel.np_hdr <= 2'(lc.valid && lc.ready && out_from_queue) + 2'(discard_pops);
    end
  end

endmodule
