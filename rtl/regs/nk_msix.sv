// MSI-X table, pending bits and vector map of one side. A trigger marks its vector as owed.
// An owed vector that is unmasked while MSI-X is enabled and the function unmasked is picked
// round robin, one per cycle, and its message is built from the table into the LP stream.
// A message is offered to LP only while its vector can send. A pick or an offered message
// whose vector is masked is withdrawn to the owed bits and picked again on unmask.
module nk_msix
  import nk_pkg::*;
#(
    parameter side_e SIDE = SIDE_H,
    parameter int unsigned LANES = 1
) (
    input logic clk,
    input logic rst_n,
    nk_csr_if.slave csr,
    // only the MSI-X and bdf fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_side_t cfg_own,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_IRQ_SRC-1:0] irq,
    input logic [NUM_DOORBELL-1:0] db_irq,
    nk_qwr_if.src lp
);

  localparam int unsigned OWN = int'(SIDE);
  localparam int unsigned SRC_MAP_QWORDS = (NUM_IRQ_SRC + 1) / 2;
  localparam int unsigned DB_MAP_QWORDS = NUM_DOORBELL / 2;
  localparam int unsigned MSG_HDR_DW = 4;

  // a read sees the writes of lower channels in its cycle in the x16 build only
  localparam bit FORWARD = LANES > 1;

  // an interface built for another lane count would drop channels without a word
  if (csr.CHANNELS != NUM_SIDES * LANES) begin : g_csr_lanes
    $error("nk_msix: csr carries %0d channels, LANES gives %0d", csr.CHANNELS, NUM_SIDES * LANES);
  end

  localparam logic [CSR_QW_ADDR_W-1:0] QW_TABLE = CSR_QW_ADDR_W'(RB_MSIX_TABLE >> 3);
  localparam logic [CSR_QW_ADDR_W-1:0] QW_PBA = CSR_QW_ADDR_W'(RB_MSIX_PBA >> 3);
  localparam logic [CSR_QW_ADDR_W-1:0] QW_SRC_MAP = CSR_QW_ADDR_W'(RB_MSIX_VECMAP >> 3);
  localparam logic [CSR_QW_ADDR_W-1:0] QW_DB_MAP = CSR_QW_ADDR_W'((RB_MSIX_VECMAP + 16'h0080) >> 3);

  // table and map
  logic [NUM_VEC-1:0][31:2] addr_lo;
  logic [NUM_VEC-1:0][31:0] addr_hi;
  logic [NUM_VEC-1:0][31:0] msg_data;
  logic [NUM_VEC-1:0] vec_mask;
  logic [2*SRC_MAP_QWORDS-1:0][VEC_W-1:0] src_map;
  logic [NUM_DOORBELL-1:0][VEC_W-1:0] db_map;

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = {8{strb[b]}};
    return result;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    return (old & ~byte_mask(strb)) | (data & byte_mask(strb));
  endfunction

  // register writes from the own side's lanes, lane 0 first
  logic [LANES-1:0] write_en;
  logic [LANES-1:0][CSR_QW_ADDR_W-1:0] write_qword;
  logic [LANES-1:0][31:0] write_low;
  logic [LANES-1:0][31:0] write_high;
  logic [LANES-1:0][3:0] low_strb;
  logic [LANES-1:0][3:0] high_strb;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      write_en[lane] = csr.req[OWN*LANES+lane] && csr.write[OWN*LANES+lane];
      write_qword[lane] = csr.addr[OWN*LANES+lane];
      write_low[lane] = csr.wdata[OWN*LANES+lane][31:0];
      write_high[lane] = csr.wdata[OWN*LANES+lane][63:32];
      low_strb[lane] = csr.strb[OWN*LANES+lane][3:0];
      high_strb[lane] = csr.strb[OWN*LANES+lane][7:4];
    end
  end

  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic table_write;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    table_write = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (write_en[lane] && write_qword[lane] >= QW_TABLE && write_qword[lane] < QW_PBA) begin
        table_write = 1'b1;
      end
    end
  end

  logic [NUM_VEC-1:0][31:2] addr_lo_next;
  logic [NUM_VEC-1:0][31:0] addr_hi_next;
  logic [NUM_VEC-1:0][31:0] msg_data_next;
  logic [2*SRC_MAP_QWORDS-1:0][VEC_W-1:0] src_map_next;
  logic [NUM_DOORBELL-1:0][VEC_W-1:0] db_map_next;

  always_comb begin
    addr_lo_next  = addr_lo;
    addr_hi_next  = addr_hi;
    msg_data_next = msg_data;
    src_map_next  = src_map;
    db_map_next   = db_map;
    for (int lane = 0; lane < LANES; lane++) begin
      if (write_en[lane]) begin
        for (int v = 0; v < NUM_VEC; v++) begin
          if (write_qword[lane] == QW_TABLE + CSR_QW_ADDR_W'(2 * v)) begin
            addr_lo_next[v] =
                30'(merge({addr_lo_next[v], 2'b00}, write_low[lane], low_strb[lane]) >> 2);
            addr_hi_next[v] = merge(addr_hi_next[v], write_high[lane], high_strb[lane]);
          end
          if (write_qword[lane] == QW_TABLE + CSR_QW_ADDR_W'(2 * v + 1)) begin
            msg_data_next[v] = merge(msg_data_next[v], write_low[lane], low_strb[lane]);
          end
        end
        for (int q = 0; q < SRC_MAP_QWORDS; q++) begin
          if (write_qword[lane] == QW_SRC_MAP + CSR_QW_ADDR_W'(q)) begin
            if (low_strb[lane][0]) src_map_next[2*q] = write_low[lane][VEC_W-1:0];
            if (high_strb[lane][0] && 2 * q + 1 < NUM_IRQ_SRC) begin
              src_map_next[2*q+1] = write_high[lane][VEC_W-1:0];
            end
          end
        end
        for (int q = 0; q < DB_MAP_QWORDS; q++) begin
          if (write_qword[lane] == QW_DB_MAP + CSR_QW_ADDR_W'(q)) begin
            if (low_strb[lane][0]) db_map_next[2*q] = write_low[lane][VEC_W-1:0];
            if (high_strb[lane][0]) db_map_next[2*q+1] = write_high[lane][VEC_W-1:0];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr_lo  <= '0;
      addr_hi  <= '0;
      msg_data <= '0;
      // with an odd source count the last entry is unmapped and stays 0
      for (int s = 0; s < 2 * SRC_MAP_QWORDS; s++) begin
        src_map[s] <= (s < NUM_IRQ_SRC) ? VEC_W'(s) : '0;
      end
      for (int i = 0; i < NUM_DOORBELL; i++) db_map[i] <= VEC_W'(i);
    end else begin
      addr_lo  <= addr_lo_next;
      addr_hi  <= addr_hi_next;
      msg_data <= msg_data_next;
      src_map  <= src_map_next;
      db_map   <= db_map_next;
    end
  end

  // triggers by vector
  logic [NUM_VEC-1:0] trigger;
  logic [NUM_VEC-1:0] trigger_q;

  always_comb begin
    trigger = '0;
    for (int s = 0; s < NUM_IRQ_SRC; s++) begin
      if (irq[s]) trigger[src_map[s]] = 1'b1;
    end
    for (int i = 0; i < NUM_DOORBELL; i++) begin
      if (db_irq[i]) trigger[db_map[i]] = 1'b1;
    end
  end

  // Vector masks, as registered and as they will be after this edge. The output register
  // is loaded from the next-cycle values, so an offered message is never masked in the
  // cycle LP takes it.
  logic [NUM_VEC-1:0] vec_mask_next;
  logic function_open;
  logic function_open_next;
  logic [NUM_VEC-1:0] vec_open;
  logic [NUM_VEC-1:0] vec_open_next;

  always_comb begin
    vec_mask_next = vec_mask;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int v = 0; v < NUM_VEC; v++) begin
        if (write_en[lane] && high_strb[lane][0] &&
            write_qword[lane] == QW_TABLE + CSR_QW_ADDR_W'(2 * v + 1)) begin
          vec_mask_next[v] = write_high[lane][0];
        end
      end
    end
  end

  assign function_open_next = cfg_own.msix_en && !cfg_own.msix_fn_mask;
  assign vec_open = function_open ? ~vec_mask : '0;
  assign vec_open_next = function_open_next ? ~vec_mask_next : '0;

  // registered masks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vec_mask <= '1;
      function_open <= 1'b0;
    end else begin
      vec_mask <= vec_mask_next;
      function_open <= function_open_next;
    end
  end

  // owed vectors and the pick
  logic [NUM_VEC-1:0] owed;
  logic [NUM_VEC-1:0] eligible;
  logic [NUM_VEC-1:0] after_last;
  logic [NUM_VEC-1:0] taken;
  logic [NUM_VEC-1:0] returned;
  logic [VEC_W-1:0] last_vec;
  logic [VEC_W-1:0] upper_index;
  logic [VEC_W-1:0] lowest_index;
  logic [VEC_W-1:0] grant_index;
  logic upper_found;
  logic any_found;
  logic out_free;
  logic pick_free;
  logic pick_valid_q;
  logic [VEC_W-1:0] pick_vec_q;
  logic pick_live;
  logic pick_load;
  logic pick_withdraw;
  logic [VEC_W-1:0] out_vec_q;
  logic out_keep;
  logic out_withdraw;
  logic pick_return_q;
  logic [VEC_W-1:0] pick_return_vec_q;
  logic out_return_q;

  assign eligible = owed & vec_open;

  // round robin: the lowest eligible vector above the last one picked, else the lowest
  always_comb begin
    for (int v = 0; v < NUM_VEC; v++) after_last[v] = VEC_W'(v) > last_vec;
  end

  nk_prio_enc #(
      .N(NUM_VEC)
  ) u_upper_pick (
      .req  (eligible & after_last),
      .found(upper_found),
      .index(upper_index)
  );

  nk_prio_enc #(
      .N(NUM_VEC)
  ) u_lowest_pick (
      .req  (eligible),
      .found(any_found),
      .index(lowest_index)
  );

  assign grant_index = upper_found ? upper_index : lowest_index;
  assign taken = (pick_free && any_found) ? NUM_VEC'(1) << grant_index : '0;

  // Stage moves. A pick whose vector is masked now is dropped, and so is one that would be
  // masked in the output register. An offered message that LP does not take is dropped when
  // its vector will be masked in the next cycle. Either way the vector is owed again, one
  // cycle later, so that the mask write decode does not reach the owed bits.
  assign out_free = !lp.valid[0] || lp.ready;
  assign pick_live = pick_valid_q && vec_open[pick_vec_q];
  assign pick_free = !pick_live || out_free;
  assign pick_load = pick_live && out_free && vec_open_next[pick_vec_q];
  assign pick_withdraw = pick_valid_q && pick_free && !pick_load;
  assign out_keep = lp.valid[0] && !lp.ready && vec_open_next[out_vec_q];
  assign out_withdraw = lp.valid[0] && !lp.ready && !vec_open_next[out_vec_q];

  // the output register is free after a withdrawal but keeps out_vec_q for a cycle
  always_comb begin
    returned = '0;
    if (pick_return_q) returned[pick_return_vec_q] = 1'b1;
    if (out_return_q) returned[out_vec_q] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trigger_q <= '0;
      owed <= '0;
      last_vec <= '1;
      pick_valid_q <= 1'b0;
      pick_vec_q <= '0;
      pick_return_q <= 1'b0;
      pick_return_vec_q <= '0;
      out_return_q <= 1'b0;
    end else begin
      trigger_q <= trigger;
      owed <= (owed & ~taken) | trigger_q | returned;
      pick_return_q <= pick_withdraw;
      pick_return_vec_q <= pick_vec_q;
      out_return_q <= out_withdraw;
      if (pick_free) begin
        pick_valid_q <= any_found;
        pick_vec_q   <= grant_index;
      end
      if (pick_free && any_found) last_vec <= grant_index;
    end
  end

  // Message beat. A message that LP does not take is built again from its entry in every
  // cycle, so it carries the entry as it was in the cycle before LP takes it.
  logic [VEC_W-1:0] build_vec;
  logic build_load;
  logic [31:0] sel_addr_lo;
  logic [31:0] sel_addr_hi;
  logic [MSG_HDR_DW-1:0][31:0] msg_hdr;

  assign build_vec   = out_free ? pick_vec_q : out_vec_q;
  assign build_load  = out_free ? pick_valid_q : 1'b1;
  assign sel_addr_lo = {addr_lo[build_vec], 2'b00};
  assign sel_addr_hi = addr_hi[build_vec];

  always_comb begin
    logic wide;
    wide = sel_addr_hi != '0;
    msg_hdr[0] = {wide ? FT_MWR64 : FT_MWR32, 14'd0, 10'd1};
    msg_hdr[1] = {cfg_own.bdf, 8'd0, 4'h0, 4'hF};
    msg_hdr[2] = wide ? sel_addr_hi : sel_addr_lo;
    msg_hdr[3] = wide ? sel_addr_lo : 32'd0;
  end

  // Output register. Valid falls without a take when the vector is masked. This is safe
  // because LP keeps nothing of a beat it did not take, and its ready does not look at valid.
  // The beat is loaded whenever the register is free, so the mask only reaches valid.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lp.valid[0] <= 1'b0;
      lp.data[0]  <= '0;
      out_vec_q   <= '0;
    end else begin
      lp.valid[0] <= pick_load || out_keep;
      if (out_free && pick_valid_q) out_vec_q <= pick_vec_q;
      if (build_load) begin
        lp.data[0] <= '0;
        lp.data[0][HDR_W-1:0] <= msg_hdr;
        lp.data[0][HDR_W+:32] <= msg_data[build_vec];
      end
    end
  end

  assign lp.sop[0] = 1'b1;
  assign lp.eop[0] = 1'b1;
  assign lp.dw_count[0] = DW_CNT_W'(HDR_SLOT_DW + 1);
  assign lp.payload_dw[0] = 11'd1;
  assign lp.bad[0] = 1'b0;
  assign lp.tracked[0] = 1'b0;
  assign lp.pfx[0] = '0;

  // Pending bits. A masked pick and a withdrawn message are owed again only later, so they
  // show here too. The output register never holds a masked vector.
  logic [NUM_VEC-1:0] held;
  logic [NUM_VEC-1:0] pending;

  always_comb begin
    held = '0;
    if (pick_valid_q) held[pick_vec_q] = 1'b1;
  end

  assign pending = (owed | held | returned) & ~vec_open;

  // read data, taken before this cycle's writes
  logic [LANES-1:0][63:0] read_word;
  logic [LANES-1:0][63:0] seen_word;
  logic [LANES-1:0][NUM_VEC-1:0] pending_seen;

  assign pending_seen[0] = pending;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned own;
      own = OWN * LANES + lane;
      read_word[lane] = '0;
      for (int v = 0; v < NUM_VEC; v++) begin
        if (csr.addr[own] == QW_TABLE + CSR_QW_ADDR_W'(2 * v)) begin
          read_word[lane] = {addr_hi[v], addr_lo[v], 2'b00};
        end
        if (csr.addr[own] == QW_TABLE + CSR_QW_ADDR_W'(2 * v + 1)) begin
          read_word[lane] = {31'd0, vec_mask[v], msg_data[v]};
        end
      end
      if (csr.addr[own] == QW_PBA) read_word[lane] = {32'd0, pending_seen[lane]};
      for (int q = 0; q < SRC_MAP_QWORDS; q++) begin
        if (csr.addr[own] == QW_SRC_MAP + CSR_QW_ADDR_W'(q)) begin
          read_word[lane] = {27'd0, src_map[2*q+1], 27'd0, src_map[2*q]};
        end
      end
      for (int q = 0; q < DB_MAP_QWORDS; q++) begin
        if (csr.addr[own] == QW_DB_MAP + CSR_QW_ADDR_W'(q)) begin
          read_word[lane] = {27'd0, db_map[2*q+1], 27'd0, db_map[2*q]};
        end
      end
    end
  end

  // A read sees the writes of lower lanes in its cycle, applied after the read select. The
  // PBA takes the vector masks as those writes leave them.
  if (FORWARD) begin : g_forward
    function automatic logic [63:0] seen_write(
        input logic [63:0] word, input logic [CSR_QW_ADDR_W-1:0] qword,
        input logic [CSR_QW_ADDR_W-1:0] written, input logic [31:0] low,
        input logic [31:0] high, input logic [3:0] lstrb, input logic [3:0] hstrb);
      logic [63:0] result;
      result = word;
      if (qword == written) begin
        if (qword >= QW_TABLE && qword < QW_TABLE + CSR_QW_ADDR_W'(2 * NUM_VEC)) begin
          result[31:0] = merge(word[31:0], low, lstrb);
          if (!qword[0]) begin
            result[1:0]   = 2'b00;
            result[63:32] = merge(word[63:32], high, hstrb);
          end else if (hstrb[0]) begin
            result[32] = high[0];
          end
        end
        if ((qword >= QW_SRC_MAP && qword < QW_SRC_MAP + CSR_QW_ADDR_W'(SRC_MAP_QWORDS)) ||
            (qword >= QW_DB_MAP && qword < QW_DB_MAP + CSR_QW_ADDR_W'(DB_MAP_QWORDS))) begin
          if (lstrb[0]) result[VEC_W-1:0] = low[VEC_W-1:0];
          if (hstrb[0] && (qword != QW_SRC_MAP + CSR_QW_ADDR_W'(SRC_MAP_QWORDS - 1) ||
                           NUM_IRQ_SRC % 2 == 0)) begin
            result[32+:VEC_W] = high[VEC_W-1:0];
          end
        end
      end
      return result;
    endfunction

    for (genvar lane = 1; lane < LANES; lane++) begin : g_lane
      logic [NUM_VEC-1:0] mask_seen;

      always_comb begin
        mask_seen = vec_mask;
        for (int j = 0; j < lane; j++) begin
          for (int v = 0; v < NUM_VEC; v++) begin
            if (write_en[j] && high_strb[j][0] &&
                write_qword[j] == QW_TABLE + CSR_QW_ADDR_W'(2 * v + 1)) begin
              mask_seen[v] = write_high[j][0];
            end
          end
        end
      end

      assign pending_seen[lane] = (owed | held | returned) & ~(function_open ? ~mask_seen : '0);
    end

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [63:0] word;
        word = read_word[lane];
        for (int j = 0; j < lane; j++) begin
          if (write_en[j]) begin
            word = seen_write(
              word,
              csr.addr[OWN*LANES+lane],
              write_qword[j],
              write_low[j],
              write_high[j],
              low_strb[j],
              high_strb[j]
            );
          end
        end
        seen_word[lane] = word;
      end
    end
  end else begin : g_no_forward
    assign seen_word = read_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.rdata <= '0;
    end else begin
      csr.rdata <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        int unsigned own;
        own = OWN * LANES + lane;
        if (csr.req[own] && !csr.write[own]) csr.rdata[own] <= seen_word[lane];
      end
    end
  end

endmodule
