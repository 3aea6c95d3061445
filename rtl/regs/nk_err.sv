// Error status, masks, counters and first-error log, error pulses toward each controller,
// and the containment state of both sides. Events (up to one per source and lane) are sorted
// by type and side in a first stage and applied to the registers in the second, so a report
// shows up in the registers and on the pulse outputs two cycles after it arrives. Link down is detected here from the
// configuration sideband and treated as one more source behind the external ones. A side's
// error interrupt rises only for a report whose ERR_STATUS bit is clear when it is applied,
// so the sort stage looks at the status as the next cycle will start with it. A report held
// back that way meets a clear of its bit in the apply cycle now and then, and then it raises
// the interrupt one cycle late, so that software never clears a bit it will not hear of. A software
// exit from containment waits until the side's flush is over.
module nk_err
  import nk_pkg::*;
#(
    parameter int unsigned LANES = 1
) (
    input logic clk,
    input logic rst_n,
    input err_event_t [NUM_ERR_SRC-1:0][LANES-1:0] events,
    nk_csr_if.slave csr,
    // only link_up is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_side_t cfg_h,
    input cfg_side_t cfg_c,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_SIDES-1:0] flush_busy,
    output logic [NUM_SIDES-1:0] contained,
    output logic [NUM_IRQ_SRC-1:0] irq_h,
    output logic [NUM_IRQ_SRC-1:0] irq_c,
    output logic h_err_cor,
    output logic h_err_nonfatal,
    output logic h_err_fatal,
    output logic c_err_cor,
    output logic c_err_nonfatal,
    output logic c_err_fatal
);

  localparam int unsigned NUM_EXT = NUM_ERR_SRC * LANES;
  localparam int unsigned NUM_IN = NUM_EXT + NUM_SIDES;
  localparam int unsigned CHANNELS = NUM_SIDES * LANES;
  // the register block reports on its lane 0
  localparam int unsigned REGS_IN = ERR_SRC_REGS * LANES;

  // a read sees the writes of lower channels in its cycle in the x16 build only
  localparam bit FORWARD = LANES > 1;

  // an interface built for another lane count would drop channels without a word
  if (csr.CHANNELS != CHANNELS) begin : g_csr_lanes
    $error("nk_err: csr carries %0d channels, LANES gives %0d", csr.CHANNELS, CHANNELS);
  end

  localparam int unsigned EVENT_CNT_W = $clog2(NUM_IN + 1);
  localparam int unsigned TYPE_W = $bits(err_type_e);
  localparam int unsigned PICK_W = $clog2(NUM_IN);
  localparam int unsigned ERR_CNT_QWORDS = (NUM_ERR_TYPES + 1) / 2;

  // quadword addresses
  localparam logic [CSR_QW_ADDR_W-1:0] QW_STATUS_MASK = CSR_QW_ADDR_W'(RB_ERR >> 3);
  localparam logic [CSR_QW_ADDR_W-1:0] QW_FIRST_INFO = CSR_QW_ADDR_W'((RB_ERR + 16'h0010) >> 3);
  localparam logic [CSR_QW_ADDR_W-1:0] QW_FIRST_HDR = CSR_QW_ADDR_W'((RB_ERR + 16'h0020) >> 3);
  localparam logic [CSR_QW_ADDR_W-1:0] QW_FIRST_PFX = CSR_QW_ADDR_W'((RB_ERR + 16'h0030) >> 3);
  localparam logic [CSR_QW_ADDR_W-1:0] QW_ERR_CNT = CSR_QW_ADDR_W'((RB_ERR + 16'h0040) >> 3);
  localparam logic [CSR_QW_ADDR_W-1:0] QW_CONTAIN = CSR_QW_ADDR_W'((RB_ERR + 16'h00C0) >> 3);

  // FIRST_INFO and CONTAIN fields
  localparam int unsigned INFO_VALID_BIT = 31;
  localparam int unsigned INFO_PFX_BIT = 9;
  localparam int unsigned INFO_SIDE_BIT = 8;
  localparam int unsigned CONTAIN_FATAL_LSB = 4;

  // Cycles a containment lasts at least. The flush only sees what has reached the queues,
  // and a TLP translated just before containment began needs up to this long to get there.
  localparam int unsigned SETTLE_CYCLES = 15;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  function automatic err_sev_e severity(input err_type_e etype);
    case (etype)
      ERR_MALFORMED, ERR_OVERSIZE: return SEV_FATAL;
      ERR_UR_WIN_MISS, ERR_UR_RID, ERR_UNSUP_TYPE, ERR_POISONED_P, ERR_POISONED_CPL,
      ERR_REG_ACCESS, ERR_CPL_TIMEOUT, ERR_UR_PASID, ERR_UR_PREFIX:
      return SEV_NONFATAL;
      ERR_CPL_STATUS, ERR_CPL_UNEXPECTED, ERR_CPL_LATE, ERR_CPL_MISMATCH, ERR_CONTAINED_DROP,
      ERR_BME_DROP, ERR_CFG_MISMATCH:
      return SEV_COR;
      default: return SEV_NONE;
    endcase
  endfunction

  // link down as extra sources
  logic [NUM_SIDES-1:0] link_up;
  logic [NUM_SIDES-1:0] link_up_q;
  logic [NUM_SIDES-1:0] link_down;
  err_event_t [NUM_IN-1:0] inputs;

  assign link_up[SIDE_H] = cfg_h.link_up;
  assign link_up[SIDE_C] = cfg_c.link_up;
  assign link_down = link_up_q & ~link_up;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_up_q <= '0;
    end else begin
      link_up_q <= link_up;
    end
  end

  // source by source, lane 0 first, which is also the order of the first-error pick
  always_comb begin
    inputs[NUM_EXT-1:0] = events;
    for (int s = 0; s < NUM_SIDES; s++) begin
      inputs[NUM_EXT+s] = '{
          valid: link_down[s],
          etype: ERR_LINK_DOWN,
          side: side_e'(s),
          hdr: '0,
          pfx_valid: 1'b0,
          pfx: '0
      };
    end
  end

  // register state
  logic [NUM_ERR_TYPES-1:0] err_status;
  logic [NUM_ERR_TYPES-1:0] err_mask;
  logic [NUM_ERR_TYPES-1:0][31:0] err_count;
  logic first_valid;
  side_e first_side;
  err_type_e first_type;
  logic [HDR_W-1:0] first_hdr;
  logic first_pfx_valid;
  logic [PFX_W-1:0] first_pfx;
  logic [NUM_SIDES-1:0] fatal_contain_en;

  // sort stage
  logic [NUM_ERR_TYPES-1:0][EVENT_CNT_W-1:0] type_count;
  logic [NUM_SIDES-1:0] side_any;
  logic [NUM_ERR_TYPES-1:0][NUM_SIDES-1:0] side_held;
  logic [NUM_SIDES-1:0][2:0] side_sev;
  logic pick_found;
  logic [PICK_W-1:0] pick_index;
  logic [NUM_IN-1:0] unmasked;
  logic [2**TYPE_W-1:0] mask_by_code;
  err_event_t [2**PICK_W-1:0] pick_inputs;

  // ERR_STATUS as it will be at the start of the next cycle, when this cycle's reports are
  // applied to it
  logic [NUM_ERR_TYPES-1:0] status_ahead;
  logic [2**TYPE_W-1:0] status_by_code;

  // padded to the index ranges, so codes past the last type read as unmasked and empty
  assign mask_by_code = (2 ** TYPE_W)'(err_mask);
  assign status_by_code = (2 ** TYPE_W)'(status_ahead);
  always_comb begin
    pick_inputs = '0;
    pick_inputs[NUM_IN-1:0] = inputs;
  end

  always_comb begin
    type_count = '0;
    side_any   = '0;
    side_held  = '0;
    side_sev   = '0;
    for (int i = 0; i < NUM_IN; i++) begin
      unmasked[i] = inputs[i].valid && !mask_by_code[inputs[i].etype];
      for (int t = 0; t < NUM_ERR_TYPES; t++) begin
        if (inputs[i].valid && inputs[i].etype == err_type_e'(t)) begin
          type_count[t] = type_count[t] + 1'b1;
        end
      end
      if (unmasked[i]) begin
        // the interrupt only for a type whose status was clear
        if (!status_by_code[inputs[i].etype]) begin
          side_any[inputs[i].side] = 1'b1;
        end else begin
          for (int t = 0; t < NUM_ERR_TYPES; t++) begin
            if (inputs[i].etype == err_type_e'(t)) side_held[t][inputs[i].side] = 1'b1;
          end
        end
        case (severity(
            inputs[i].etype
        ))
          SEV_COR: side_sev[inputs[i].side][0] = 1'b1;
          SEV_NONFATAL: side_sev[inputs[i].side][1] = 1'b1;
          SEV_FATAL: side_sev[inputs[i].side][2] = 1'b1;
          default: ;
        endcase
      end
    end

    // The configuration mismatch concerns both sides, so its one report pulses and
    // interrupts both. Only the register block reports it.
    if (unmasked[REGS_IN] && inputs[REGS_IN].etype == ERR_CFG_MISMATCH) begin
      if (!status_ahead[ERR_CFG_MISMATCH]) side_any = '1;
      else side_held[ERR_CFG_MISMATCH] = '1;
      for (int s = 0; s < NUM_SIDES; s++) side_sev[s][0] = 1'b1;
    end
  end

  nk_prio_enc #(
      .N(NUM_IN)
  ) u_first_pick (
      .req  (unmasked),
      .found(pick_found),
      .index(pick_index)
  );

  logic [NUM_ERR_TYPES-1:0][EVENT_CNT_W-1:0] type_count_q;
  logic [NUM_SIDES-1:0] side_any_q;
  logic [NUM_ERR_TYPES-1:0][NUM_SIDES-1:0] side_held_q;
  logic [NUM_SIDES-1:0] side_rearm_q;
  logic [NUM_SIDES-1:0][2:0] side_sev_q;
  logic pick_valid_q;
  err_type_e pick_type_q;
  side_e pick_side_q;
  logic [HDR_W-1:0] pick_hdr_q;
  logic pick_pfx_valid_q;
  logic [PFX_W-1:0] pick_pfx_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      type_count_q <= '0;
      side_any_q <= '0;
      side_held_q <= '0;
      side_sev_q <= '0;
      pick_valid_q <= 1'b0;
      pick_type_q <= ERR_UR_WIN_MISS;
      pick_side_q <= SIDE_H;
      pick_hdr_q <= '0;
      pick_pfx_valid_q <= 1'b0;
      pick_pfx_q <= '0;
    end else begin
      type_count_q <= type_count;
      side_any_q   <= side_any;
      side_held_q  <= side_held;
      side_sev_q   <= side_sev;
      pick_valid_q <= pick_found;
      if (pick_found) begin
        pick_type_q <= pick_inputs[pick_index].etype;
        pick_side_q <= pick_inputs[pick_index].side;
        pick_hdr_q <= pick_inputs[pick_index].hdr;
        // a report without a prefix logs zero, whatever its source drove beside it
        pick_pfx_valid_q <= pick_inputs[pick_index].pfx_valid;
        pick_pfx_q <= pick_inputs[pick_index].pfx_valid ? pick_inputs[pick_index].pfx : '0;
      end
    end
  end

  // software writes in channel order
  logic [NUM_ERR_TYPES-1:0] status_clear;
  logic [NUM_ERR_TYPES-1:0] mask_next;
  logic [2*ERR_CNT_QWORDS-1:0] count_clear;
  logic first_clear;
  logic [NUM_SIDES-1:0] contain_write;
  logic [NUM_SIDES-1:0] contain_value;
  logic [NUM_SIDES-1:0] fatal_en_next;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return result;
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = {8{strb[b]}};
    return result;
  endfunction

  always_comb begin
    status_clear = '0;
    mask_next = err_mask;
    count_clear = '0;
    first_clear = 1'b0;
    contain_write = '0;
    contain_value = '0;
    fatal_en_next = fatal_contain_en;
    for (int s = 0; s < CHANNELS; s++) begin
      logic [31:0] low;
      logic [31:0] high;
      logic [ 3:0] low_strb;
      logic [ 3:0] high_strb;
      low = csr.wdata[s][31:0];
      high = csr.wdata[s][63:32];
      low_strb = csr.strb[s][3:0];
      high_strb = csr.strb[s][7:4];

      if (csr.req[s] && csr.write[s]) begin
        if (csr.addr[s] == QW_STATUS_MASK) begin
          status_clear |= NUM_ERR_TYPES'(low & byte_mask(low_strb));
          mask_next = NUM_ERR_TYPES'(merge(32'(mask_next), high, high_strb));
        end

        if (csr.addr[s] == QW_FIRST_INFO && low_strb[3] && low[INFO_VALID_BIT]) begin
          first_clear = 1'b1;
        end

        for (int q = 0; q < ERR_CNT_QWORDS; q++) begin
          if (csr.addr[s] == QW_ERR_CNT + CSR_QW_ADDR_W'(q)) begin
            if (|low_strb) count_clear[2*q] = 1'b1;
            if (|high_strb) count_clear[2*q+1] = 1'b1;
          end
        end

        if (csr.addr[s] == QW_CONTAIN && low_strb[0]) begin
          contain_write = '1;
          contain_value = low[NUM_SIDES-1:0];
          fatal_en_next = low[CONTAIN_FATAL_LSB+:NUM_SIDES];
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_ERR_TYPES; t++) begin
      status_ahead[t] = (err_status[t] && !status_clear[t]) || type_count_q[t] != '0;
    end
  end

  // held reports whose bit is cleared in the cycle they are applied
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_rearm_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        side_rearm_q[s] <= 1'b0;
        for (int t = 0; t < NUM_ERR_TYPES; t++) begin
          if (side_held_q[t][s] && status_clear[t]) side_rearm_q[s] <= 1'b1;
        end
      end
    end
  end

  // status, mask, counters and first-error log
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_status <= '0;
      err_mask <= '0;
      err_count <= '0;
      first_valid <= 1'b0;
      first_side <= SIDE_H;
      first_type <= ERR_UR_WIN_MISS;
      first_hdr <= '0;
      first_pfx_valid <= 1'b0;
      first_pfx <= '0;
      fatal_contain_en <= '0;
    end else begin
      for (int t = 0; t < NUM_ERR_TYPES; t++) begin
        err_status[t] <= (err_status[t] && !status_clear[t]) || type_count_q[t] != '0;
        // the add does not wait for the address decode of a clear
        err_count[t] <= count_clear[t] ? 32'(type_count_q[t]) : err_count[t] + 32'(type_count_q[t]);
      end
      err_mask <= mask_next;
      fatal_contain_en <= fatal_en_next;
      if (pick_valid_q && (!first_valid || first_clear)) begin
        first_valid <= 1'b1;
        first_side <= pick_side_q;
        first_type <= pick_type_q;
        first_hdr <= pick_hdr_q;
        first_pfx_valid <= pick_pfx_valid_q;
        first_pfx <= pick_pfx_q;
      end else if (first_clear) begin
        first_valid <= 1'b0;
        first_side <= SIDE_H;
        first_type <= ERR_UR_WIN_MISS;
        first_hdr <= '0;
        first_pfx_valid <= 1'b0;
        first_pfx <= '0;
      end
    end
  end

  // Containment. A software exit is held until the side has been contained for the settle
  // time and its flush is over. Hardware entry wins over an exit and cancels a held one.
  logic [NUM_SIDES-1:0] contain_enter;
  logic [NUM_SIDES-1:0] contained_next;
  logic [NUM_SIDES-1:0] contain_rise_q;
  logic [NUM_SIDES-1:0] exit_pending;
  logic [NUM_SIDES-1:0] exit_ready;
  logic [NUM_SIDES-1:0] exit_now;
  logic [NUM_SIDES-1:0][SETTLE_W-1:0] settle;

  always_comb begin
    for (int s = 0; s < NUM_SIDES; s++) begin
      contain_enter[s] = link_down[s] || (side_sev_q[s][2] && fatal_contain_en[s]);
      exit_ready[s] = settle[s] == SETTLE_W'(SETTLE_CYCLES) && !flush_busy[s];
      exit_now[s] = contained[s] && !contain_enter[s] && exit_ready[s] &&
          (exit_pending[s] || (contain_write[s] && !contain_value[s]));
      contained_next[s] = contain_enter[s] || (contain_write[s] && contain_value[s]) ||
          (contained[s] && !exit_now[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contained <= '0;
      contain_rise_q <= '0;
      exit_pending <= '0;
      settle <= '0;
    end else begin
      contained <= contained_next;
      contain_rise_q <= contained_next & ~contained;
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (!contained[s] || contain_enter[s] || exit_now[s]) begin
          exit_pending[s] <= 1'b0;
        end else if (contain_write[s]) begin
          exit_pending[s] <= !contain_value[s];
        end
        if (!contained[s]) settle[s] <= '0;
        else if (settle[s] != SETTLE_W'(SETTLE_CYCLES)) settle[s] <= settle[s] + 1'b1;
      end
    end
  end

  // pulses
  always_comb begin
    irq_h = '0;
    irq_c = '0;
    irq_h[int'(IRQ_ERROR)] = side_any_q[SIDE_H] || side_rearm_q[SIDE_H];
    irq_c[int'(IRQ_ERROR)] = side_any_q[SIDE_C] || side_rearm_q[SIDE_C];
    irq_h[int'(IRQ_CONTAIN)] = contain_rise_q[SIDE_H];
    irq_c[int'(IRQ_CONTAIN)] = contain_rise_q[SIDE_C];
  end

  assign h_err_cor = side_sev_q[SIDE_H][0];
  assign h_err_nonfatal = side_sev_q[SIDE_H][1];
  assign h_err_fatal = side_sev_q[SIDE_H][2];
  assign c_err_cor = side_sev_q[SIDE_C][0];
  assign c_err_nonfatal = side_sev_q[SIDE_C][1];
  assign c_err_fatal = side_sev_q[SIDE_C][2];

  // read data, taken before this cycle's writes
  logic [31:0] first_info;
  logic [31:0] contain_word;

  always_comb begin
    first_info = '0;
    first_info[INFO_VALID_BIT] = first_valid;
    first_info[INFO_PFX_BIT] = first_pfx_valid;
    first_info[INFO_SIDE_BIT] = first_side;
    first_info[TYPE_W-1:0] = first_type;
    contain_word = '0;
    contain_word[NUM_SIDES-1:0] = contained;
    contain_word[CONTAIN_FATAL_LSB+:NUM_SIDES] = fatal_contain_en;
  end

  function automatic logic [31:0] count_word(input logic [NUM_ERR_TYPES-1:0][31:0] counts,
                                             input int unsigned index);
    return (index < NUM_ERR_TYPES) ? counts[index] : 32'd0;
  endfunction

  logic [CHANNELS-1:0][63:0] read_word;
  logic [CHANNELS-1:0][63:0] seen_word;

  always_comb begin
    for (int s = 0; s < CHANNELS; s++) begin
      read_word[s] = '0;
      if (csr.addr[s] == QW_STATUS_MASK) read_word[s] = {32'(err_mask), 32'(err_status)};
      if (csr.addr[s] == QW_FIRST_INFO) read_word[s] = {32'd0, first_info};
      if (csr.addr[s] == QW_FIRST_HDR) read_word[s] = first_hdr[63:0];
      if (csr.addr[s] == QW_FIRST_HDR + 1'b1) read_word[s] = first_hdr[127:64];
      if (csr.addr[s] == QW_FIRST_PFX) read_word[s] = {32'd0, first_pfx};
      for (int q = 0; q < ERR_CNT_QWORDS; q++) begin
        if (csr.addr[s] == QW_ERR_CNT + CSR_QW_ADDR_W'(q)) begin
          read_word[s] = {count_word(err_count, 2 * q + 1), count_word(err_count, 2 * q)};
        end
      end
      if (csr.addr[s] == QW_CONTAIN) read_word[s] = {32'd0, contain_word};
    end
  end

  // A lower channel's write as a read of the same cycle sees it, applied to the word read
  // from the registers. Hardware events of the cycle stay out, as they do for a write.
  if (FORWARD) begin : g_forward
    function automatic logic first_log_qword(input logic [CSR_QW_ADDR_W-1:0] qword);
      return qword == QW_FIRST_INFO || qword == QW_FIRST_HDR || qword == QW_FIRST_HDR + 1'b1 ||
          qword == QW_FIRST_PFX;
    endfunction

    function automatic logic [63:0] seen_write(
        input logic [63:0] word, input logic [CSR_QW_ADDR_W-1:0] qword,
        input logic [CSR_QW_ADDR_W-1:0] write_qword, input logic [63:0] data,
        input logic [7:0] strb, input logic [NUM_SIDES-1:0] exit_allowed);
      logic [63:0] result;
      logic [63:0] bytes;
      result = word;
      bytes  = {byte_mask(strb[7:4]), byte_mask(strb[3:0])};
      if (first_log_qword(
              qword
          ) && write_qword == QW_FIRST_INFO && strb[3] && data[INFO_VALID_BIT]) begin
        result = '0;
      end
      if (qword == write_qword) begin
        if (qword == QW_STATUS_MASK) begin
          result[31:0]  = word[31:0] & ~(data[31:0] & bytes[31:0]);
          result[63:32] = 32'(NUM_ERR_TYPES'(merge(word[63:32], data[63:32], strb[7:4])));
        end
        for (int q = 0; q < ERR_CNT_QWORDS; q++) begin
          if (qword == QW_ERR_CNT + CSR_QW_ADDR_W'(q)) result = word & ~bytes;
        end
        if (qword == QW_CONTAIN && strb[0]) begin
          for (int side = 0; side < NUM_SIDES; side++) begin
            result[side] = data[side] || (word[side] && !exit_allowed[side]);
          end
          result[CONTAIN_FATAL_LSB+:NUM_SIDES] = data[CONTAIN_FATAL_LSB+:NUM_SIDES];
        end
      end
      return result;
    endfunction

    always_comb begin
      for (int s = 0; s < CHANNELS; s++) begin
        logic [63:0] word;
        word = read_word[s];
        for (int j = 0; j < s; j++) begin
          if (csr.req[j] && csr.write[j]) begin
            word = seen_write(word, csr.addr[s], csr.addr[j], csr.wdata[j], csr.strb[j],
                              exit_ready & contained);
          end
        end
        seen_word[s] = word;
      end
    end
  end else begin : g_no_forward
    assign seen_word = read_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.rdata <= '0;
    end else begin
      for (int s = 0; s < CHANNELS; s++) begin
        csr.rdata[s] <= (csr.req[s] && !csr.write[s]) ? seen_word[s] : 64'd0;
      end
    end
  end

endmodule
