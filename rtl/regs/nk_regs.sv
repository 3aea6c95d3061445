// Register block for both BARs. Each access is decoded in the cycle it is applied and handed
// on in that same cycle to the unit that owns the offset, on the channel of the side and lane
// it came from (side * LANES + lane). The owner answers a read one cycle later and we pick its
// data by the route kept from the access cycle. We hold the identity, build and status
// registers and the counters, and apply the channels to them in channel order.
module nk_regs
  import nk_pkg::*;
#(
    parameter bit TRACKER_EN = 1'b1,
    parameter bit SEGMENT_EN = 1'b1,
    parameter int unsigned LANES = 1
) (
    input logic clk,
    input logic rst_n,
    nk_reg_if.dst reg_h,
    nk_reg_if.dst reg_c,
    // only the link and size fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_side_t cfg_h,
    input cfg_side_t cfg_c,
    /* verilator lint_on UNUSEDSIGNAL */
    input cnt_event_t [LANES-1:0] cnt_h,
    input cnt_event_t [LANES-1:0] cnt_c,
    input logic [NUM_SIDES-1:0] lp_drop_log,
    input logic [NUM_SIDES-1:0] lp_drop_msg,
    nk_csr_if.master csr_xlat_h,
    nk_csr_if.master csr_xlat_c,
    nk_csr_if.master csr_npt_h,
    nk_csr_if.master csr_npt_c,
    nk_csr_if.master csr_err,
    nk_csr_if.master csr_trk,
    nk_csr_if.master csr_db_h,
    nk_csr_if.master csr_db_c,
    nk_csr_if.master csr_msix_h,
    nk_csr_if.master csr_msix_c,
    output err_event_t err
);

  localparam logic [31:0] ID_VALUE = 32'h4E4B_0102;
  localparam int unsigned NUM_CNT = 8;
  localparam int unsigned CHANNELS = NUM_SIDES * LANES;
  localparam int unsigned CNT_ADD_W = $clog2(LANES + 1);

  // A read sees the writes of lower channels in its cycle only in the x16 build. With one
  // lane a read returns the registers as they were before the cycle's writes, as in 1.1.
  localparam bit FORWARD = LANES > 1;

  // an interface built for another lane count would drop channels without a word
  if (csr_xlat_h.CHANNELS != CHANNELS || csr_xlat_c.CHANNELS != CHANNELS ||
      csr_npt_h.CHANNELS != CHANNELS || csr_npt_c.CHANNELS != CHANNELS ||
      csr_err.CHANNELS != CHANNELS || csr_trk.CHANNELS != CHANNELS ||
      csr_db_h.CHANNELS != CHANNELS || csr_db_c.CHANNELS != CHANNELS ||
      csr_msix_h.CHANNELS != CHANNELS || csr_msix_c.CHANNELS != CHANNELS ||
      reg_h.LANES != LANES || reg_c.LANES != LANES) begin : g_csr_lanes
    $error("nk_regs: a register interface is not built for LANES %0d", LANES);
  end

  // quadword addresses of our own registers
  localparam logic [CSR_QW_ADDR_W-1:0] QW_ID_BUILD = CSR_QW_ADDR_W'(16'h0000 >> 3);
  localparam logic [CSR_QW_ADDR_W-1:0] QW_STATUS = CSR_QW_ADDR_W'(16'h0008 >> 3);
  localparam logic [CSR_QW_ADDR_W-1:0] QW_CNT_H = CSR_QW_ADDR_W'(16'h0100 >> 3);
  localparam logic [CSR_QW_ADDR_W-1:0] QW_CNT_C = CSR_QW_ADDR_W'(16'h0140 >> 3);
  localparam logic [CSR_QW_ADDR_W-1:0] QW_CDROP_H = CSR_QW_ADDR_W'(16'h0180 >> 3);
  localparam logic [CSR_QW_ADDR_W-1:0] QW_CDROP_C = CSR_QW_ADDR_W'(16'h0188 >> 3);
  localparam int unsigned CNT_QWORDS = NUM_CNT / 2;

  // CONTAIN in the error block, read alongside STATUS for the containment bits
  localparam logic [CSR_QW_ADDR_W-1:0] QW_CONTAIN = CSR_QW_ADDR_W'((RB_ERR + 16'h00C0) >> 3);
  localparam int unsigned STATUS_CONTAIN_LSB = 4;

  // doorbell block layout
  localparam logic [REG_ADDR_W-1:0] DB_RING_OFFSET = RB_DOORBELL + 16'h0008;
  localparam logic [REG_ADDR_W-1:0] SPAD_OWN_OFFSET = RB_DOORBELL + 16'h0020;
  localparam logic [REG_ADDR_W-1:0] SPAD_PEER_OFFSET = RB_DOORBELL + 16'h0040;
  localparam logic [REG_ADDR_W-1:0] SPAD_PEER_END = SPAD_PEER_OFFSET + 16'(4 * NUM_SPAD);
  localparam logic [CSR_QW_ADDR_W-1:0] SPAD_PEER_SHIFT_QW =
      CSR_QW_ADDR_W'((SPAD_PEER_OFFSET - SPAD_OWN_OFFSET) >> 3);
  localparam logic [REG_ADDR_W-1:0] MSIX_END = 16'h5000;

  // the guest banks at 0x2000 and the guest set registers at 0x2800
  localparam logic [REG_ADDR_W-1:0] TRACKER_END = 16'h2900;

  // PASID tables, each owned by its side's translation unit
  localparam logic [REG_ADDR_W-1:0] PASID_H = 16'h5000;
  localparam logic [REG_ADDR_W-1:0] PASID_C = 16'h5200;
  localparam int unsigned PASID_BYTES = 512;

  typedef enum logic [3:0] {
    ROUTE_NONE,
    ROUTE_LOCAL,
    ROUTE_XLAT_H,
    ROUTE_XLAT_C,
    ROUTE_NPT_H,
    ROUTE_NPT_C,
    ROUTE_ERR,
    ROUTE_TRK,
    ROUTE_DB_OWN,
    ROUTE_DB_PEER,
    ROUTE_MSIX
  } route_e;

  function automatic route_e decode(input logic [REG_ADDR_W-1:0] offset);
    if (offset < RB_COUNTERS + 16'(RB_BLOCK_BYTES)) return ROUTE_LOCAL;
    if (offset >= RB_XLAT_H && offset < RB_XLAT_H + 16'(RB_XLAT_BYTES)) return ROUTE_XLAT_H;
    if (offset >= RB_XLAT_C && offset < RB_XLAT_C + 16'(RB_XLAT_BYTES)) return ROUTE_XLAT_C;
    if (offset >= RB_NPT_H && offset < RB_NPT_H + 16'(RB_BLOCK_BYTES)) return ROUTE_NPT_H;
    if (offset >= RB_NPT_C && offset < RB_NPT_C + 16'(RB_BLOCK_BYTES)) return ROUTE_NPT_C;
    if (offset >= RB_ERR && offset < RB_ERR + 16'(RB_BLOCK_BYTES)) return ROUTE_ERR;
    if (offset >= RB_TRACKER && offset < TRACKER_END) begin
      return TRACKER_EN ? ROUTE_TRK : ROUTE_NONE;
    end
    if (offset >= RB_DOORBELL && offset < RB_DOORBELL + 16'(RB_BLOCK_BYTES)) begin
      if (offset == DB_RING_OFFSET) return ROUTE_DB_PEER;
      if (offset >= SPAD_PEER_OFFSET && offset < SPAD_PEER_END) return ROUTE_DB_PEER;
      return ROUTE_DB_OWN;
    end
    if (offset >= RB_MSIX_TABLE && offset < MSIX_END) return ROUTE_MSIX;
    if (offset >= PASID_H && offset < PASID_H + 16'(PASID_BYTES)) return ROUTE_XLAT_H;
    if (offset >= PASID_C && offset < PASID_C + 16'(PASID_BYTES)) return ROUTE_XLAT_C;
    return ROUTE_NONE;
  endfunction

  // accesses by channel
  logic [CHANNELS-1:0] acc_valid;
  logic [CHANNELS-1:0] acc_write;
  logic [CHANNELS-1:0][CSR_QW_ADDR_W-1:0] acc_addr;
  logic [CHANNELS-1:0][7:0] acc_strb;
  logic [CHANNELS-1:0][63:0] acc_wdata;
  logic [CHANNELS-1:0][63:0] rdata;

  function automatic int unsigned side_of(input int unsigned channel);
    return channel / LANES;
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned CH_H = int'(SIDE_H) * LANES + lane;
    localparam int unsigned CH_C = int'(SIDE_C) * LANES + lane;

    assign acc_valid[CH_H] = reg_h.valid[lane];
    assign acc_write[CH_H] = reg_h.write[lane];
    assign acc_addr[CH_H] = reg_h.addr[lane];
    assign acc_strb[CH_H] = reg_h.strb[lane];
    assign acc_wdata[CH_H] = reg_h.wdata[lane];
    assign acc_valid[CH_C] = reg_c.valid[lane];
    assign acc_write[CH_C] = reg_c.write[lane];
    assign acc_addr[CH_C] = reg_c.addr[lane];
    assign acc_strb[CH_C] = reg_c.strb[lane];
    assign acc_wdata[CH_C] = reg_c.wdata[lane];
    assign reg_h.rdata[lane] = rdata[CH_H];
    assign reg_c.rdata[lane] = rdata[CH_C];
  end

  // decode
  route_e route[CHANNELS];
  logic [CHANNELS-1:0] status_read;
  logic [CHANNELS-1:0][CSR_QW_ADDR_W-1:0] db_addr;
  logic [CHANNELS-1:0][CSR_QW_ADDR_W-1:0] err_addr;

  always_comb begin
    for (int s = 0; s < CHANNELS; s++) begin
      logic [REG_ADDR_W-1:0] offset;
      offset = {acc_addr[s], 3'b000};
      route[s] = decode(offset);
      status_read[s] = acc_valid[s] && !acc_write[s] && acc_addr[s] == QW_STATUS;

      // the peer's scratchpads are that doorbell instance's own ones
      db_addr[s] = acc_addr[s];
      if (offset >= SPAD_PEER_OFFSET && offset < SPAD_PEER_END) begin
        db_addr[s] = acc_addr[s] - SPAD_PEER_SHIFT_QW;
      end

      err_addr[s] = status_read[s] ? QW_CONTAIN : acc_addr[s];
    end
  end

  // requests per owner and channel
  logic [CHANNELS-1:0] to_xlat_h;
  logic [CHANNELS-1:0] to_xlat_c;
  logic [CHANNELS-1:0] to_npt_h;
  logic [CHANNELS-1:0] to_npt_c;
  logic [CHANNELS-1:0] to_err;
  logic [CHANNELS-1:0] to_trk;
  logic [CHANNELS-1:0] to_db_h;
  logic [CHANNELS-1:0] to_db_c;
  logic [CHANNELS-1:0] to_msix;

  always_comb begin
    for (int s = 0; s < CHANNELS; s++) begin
      logic own_h;
      own_h = side_of(s) == int'(SIDE_H);
      to_xlat_h[s] = acc_valid[s] && route[s] == ROUTE_XLAT_H;
      to_xlat_c[s] = acc_valid[s] && route[s] == ROUTE_XLAT_C;
      to_npt_h[s] = acc_valid[s] && route[s] == ROUTE_NPT_H;
      to_npt_c[s] = acc_valid[s] && route[s] == ROUTE_NPT_C;
      to_err[s] = (acc_valid[s] && route[s] == ROUTE_ERR) || status_read[s];
      to_trk[s] = acc_valid[s] && route[s] == ROUTE_TRK;
      to_msix[s] = acc_valid[s] && route[s] == ROUTE_MSIX;
      to_db_h[s] = acc_valid[s] && route[s] == (own_h ? ROUTE_DB_OWN : ROUTE_DB_PEER);
      to_db_c[s] = acc_valid[s] && route[s] == (own_h ? ROUTE_DB_PEER : ROUTE_DB_OWN);
    end
  end

  // owner channels
  assign csr_xlat_h.req = to_xlat_h;
  assign csr_xlat_h.write = acc_write;
  assign csr_xlat_h.addr = acc_addr;
  assign csr_xlat_h.strb = acc_strb;
  assign csr_xlat_h.wdata = acc_wdata;

  assign csr_xlat_c.req = to_xlat_c;
  assign csr_xlat_c.write = acc_write;
  assign csr_xlat_c.addr = acc_addr;
  assign csr_xlat_c.strb = acc_strb;
  assign csr_xlat_c.wdata = acc_wdata;

  assign csr_npt_h.req = to_npt_h;
  assign csr_npt_h.write = acc_write;
  assign csr_npt_h.addr = acc_addr;
  assign csr_npt_h.strb = acc_strb;
  assign csr_npt_h.wdata = acc_wdata;

  assign csr_npt_c.req = to_npt_c;
  assign csr_npt_c.write = acc_write;
  assign csr_npt_c.addr = acc_addr;
  assign csr_npt_c.strb = acc_strb;
  assign csr_npt_c.wdata = acc_wdata;

  assign csr_err.req = to_err;
  assign csr_err.write = acc_write & ~status_read;
  assign csr_err.addr = err_addr;
  assign csr_err.wdata = acc_wdata;
  always_comb begin
    for (int s = 0; s < CHANNELS; s++) begin
      csr_err.strb[s] = status_read[s] ? 8'h0F : acc_strb[s];
    end
  end

  assign csr_trk.req = TRACKER_EN ? to_trk : '0;
  assign csr_trk.write = acc_write;
  assign csr_trk.addr = acc_addr;
  assign csr_trk.strb = acc_strb;
  assign csr_trk.wdata = acc_wdata;

  assign csr_db_h.req = to_db_h;
  assign csr_db_h.write = acc_write;
  assign csr_db_h.addr = db_addr;
  assign csr_db_h.strb = acc_strb;
  assign csr_db_h.wdata = acc_wdata;

  assign csr_db_c.req = to_db_c;
  assign csr_db_c.write = acc_write;
  assign csr_db_c.addr = db_addr;
  assign csr_db_c.strb = acc_strb;
  assign csr_db_c.wdata = acc_wdata;

  // each MSI-X instance sees its own side only
  logic [CHANNELS-1:0] channel_of_h;

  always_comb begin
    for (int s = 0; s < CHANNELS; s++) channel_of_h[s] = side_of(s) == int'(SIDE_H);
  end

  assign csr_msix_h.req   = to_msix & channel_of_h;
  assign csr_msix_h.write = acc_write;
  assign csr_msix_h.addr  = acc_addr;
  assign csr_msix_h.strb  = acc_strb;
  assign csr_msix_h.wdata = acc_wdata;

  assign csr_msix_c.req   = to_msix & ~channel_of_h;
  assign csr_msix_c.write = acc_write;
  assign csr_msix_c.addr  = acc_addr;
  assign csr_msix_c.strb  = acc_strb;
  assign csr_msix_c.wdata = acc_wdata;

  // configuration mismatch, judged only while both links are up
  logic both_up;
  logic payload_mismatch;
  logic read_req_mismatch;
  logic payload_mismatch_q;
  logic read_req_mismatch_q;
  logic mismatch_rise_q;

  assign both_up = cfg_h.link_up && cfg_c.link_up;
  assign payload_mismatch = both_up && size_code_bytes(
      cfg_h.max_payload
  ) != size_code_bytes(
      cfg_c.max_payload
  );
  assign read_req_mismatch = both_up && size_code_bytes(
      cfg_h.max_read_req
  ) != size_code_bytes(
      cfg_c.max_read_req
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      payload_mismatch_q <= 1'b0;
      read_req_mismatch_q <= 1'b0;
      mismatch_rise_q <= 1'b0;
    end else begin
      payload_mismatch_q <= payload_mismatch;
      read_req_mismatch_q <= read_req_mismatch;
      mismatch_rise_q <= (payload_mismatch && !payload_mismatch_q) ||
          (read_req_mismatch && !read_req_mismatch_q);
    end
  end

  assign err.valid = mismatch_rise_q;
  assign err.etype = ERR_CFG_MISMATCH;
  assign err.side = SIDE_H;
  assign err.hdr = '0;
  assign err.pfx_valid = 1'b0;
  assign err.pfx = '0;

  // ingress counters
  // cnt_event_t lists FWD_P first, which lands in its top bit
  function automatic logic [NUM_CNT-1:0] flip_order(input logic [NUM_CNT-1:0] events);
    logic [NUM_CNT-1:0] flipped;
    for (int k = 0; k < NUM_CNT; k++) flipped[k] = events[NUM_CNT-1-k];
    return flipped;
  endfunction

  logic [NUM_SIDES-1:0][NUM_CNT-1:0][31:0] counter;
  logic [NUM_SIDES-1:0][NUM_CNT-1:0][CNT_ADD_W-1:0] counter_inc;
  logic [NUM_SIDES-1:0][NUM_CNT-1:0] counter_clear;

  // each lane counts one
  always_comb begin
    counter_inc = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [NUM_CNT-1:0] h_events;
      logic [NUM_CNT-1:0] c_events;
      h_events = flip_order(cnt_h[lane]);
      c_events = flip_order(cnt_c[lane]);
      for (int k = 0; k < NUM_CNT; k++) begin
        counter_inc[SIDE_H][k] += CNT_ADD_W'(h_events[k]);
        counter_inc[SIDE_C][k] += CNT_ADD_W'(c_events[k]);
      end
    end
  end

  function automatic logic [CSR_QW_ADDR_W-1:0] counter_qword(input int bank,
                                                             input logic [CSR_QW_ADDR_W-1:0] q);
    return ((bank == int'(SIDE_H)) ? QW_CNT_H : QW_CNT_C) + q;
  endfunction

  always_comb begin
    counter_clear = '0;
    for (int s = 0; s < CHANNELS; s++) begin
      for (int bank = 0; bank < NUM_SIDES; bank++) begin
        for (int q = 0; q < CNT_QWORDS; q++) begin
          logic [CSR_QW_ADDR_W-1:0] qword;
          qword = counter_qword(bank, CSR_QW_ADDR_W'(q));
          if (acc_valid[s] && acc_write[s] && acc_addr[s] == qword) begin
            if (|acc_strb[s][3:0]) counter_clear[bank][2*q] = 1'b1;
            if (|acc_strb[s][7:4]) counter_clear[bank][2*q+1] = 1'b1;
          end
        end
      end
    end
  end

  // The sums for every possible count are formed from the counter alone, and the events and
  // the clear decode only pick one, which keeps them out of the carry chain.
  logic [NUM_SIDES-1:0][NUM_CNT-1:0][31:0] counter_next;

  always_comb begin
    for (int bank = 0; bank < NUM_SIDES; bank++) begin
      for (int k = 0; k < NUM_CNT; k++) begin
        counter_next[bank][k] = counter[bank][k];
        for (int add = 1; add <= LANES; add++) begin
          if (counter_inc[bank][k] == CNT_ADD_W'(add)) begin
            counter_next[bank][k] = counter[bank][k] + 32'(add);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter <= '0;
    end else begin
      for (int bank = 0; bank < NUM_SIDES; bank++) begin
        for (int k = 0; k < NUM_CNT; k++) begin
          counter[bank][k] <= counter_clear[bank][k] ? 32'(counter_inc[bank][k]) :
              counter_next[bank][k];
        end
      end
    end
  end

  // Containment drop counters, log writes low and messages high in each side's quadword
  logic [NUM_SIDES-1:0][1:0][31:0] drop_counter;
  logic [NUM_SIDES-1:0][1:0] drop_inc;
  logic [NUM_SIDES-1:0][1:0] drop_clear;

  always_comb begin
    drop_clear = '0;
    for (int bank = 0; bank < NUM_SIDES; bank++) begin
      drop_inc[bank] = {lp_drop_msg[bank], lp_drop_log[bank]};
      for (int s = 0; s < CHANNELS; s++) begin
        if (acc_valid[s] && acc_write[s] &&
            acc_addr[s] == ((bank == int'(SIDE_H)) ? QW_CDROP_H : QW_CDROP_C)) begin
          if (|acc_strb[s][3:0]) drop_clear[bank][0] = 1'b1;
          if (|acc_strb[s][7:4]) drop_clear[bank][1] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_counter <= '0;
    end else begin
      for (int bank = 0; bank < NUM_SIDES; bank++) begin
        for (int k = 0; k < 2; k++) begin
          drop_counter[bank][k] <= drop_clear[bank][k] ? 32'(drop_inc[bank][k]) :
              drop_inc[bank][k] ? drop_counter[bank][k] + 32'd1 : drop_counter[bank][k];
        end
      end
    end
  end

  // own read data, taken before this cycle's writes
  logic [31:0] status_word;
  logic [31:0] build_word;

  assign build_word = {29'd0, LANES > 1, SEGMENT_EN, TRACKER_EN};
  assign status_word = {
    28'd0, read_req_mismatch_q, payload_mismatch_q, cfg_c.link_up, cfg_h.link_up
  };

  function automatic logic [63:0] local_read(input logic [CSR_QW_ADDR_W-1:0] qword,
                                             input logic [31:0] status, input logic [31:0] build,
                                             input logic [NUM_SIDES-1:0][NUM_CNT-1:0][31:0] cnt,
                                             input logic [NUM_SIDES-1:0][1:0][31:0] drops);
    if (qword == QW_ID_BUILD) return {build, ID_VALUE};
    if (qword == QW_STATUS) return {32'd0, status};
    if (qword == QW_CDROP_H) return {drops[SIDE_H][1], drops[SIDE_H][0]};
    if (qword == QW_CDROP_C) return {drops[SIDE_C][1], drops[SIDE_C][0]};
    for (int q = 0; q < CNT_QWORDS; q++) begin
      if (qword == QW_CNT_H + CSR_QW_ADDR_W'(q)) return {cnt[SIDE_H][2*q+1], cnt[SIDE_H][2*q]};
      if (qword == QW_CNT_C + CSR_QW_ADDR_W'(q)) return {cnt[SIDE_C][2*q+1], cnt[SIDE_C][2*q]};
    end
    return 64'd0;
  endfunction

  // Counters cleared by a lower channel of the same cycle read 0. The compare runs beside
  // the read select and only masks its result, so no write merge sits in front of it.
  logic [CHANNELS-1:0][63:0] cleared_bytes;

  if (FORWARD) begin : g_forward
    function automatic logic counter_like(input logic [CSR_QW_ADDR_W-1:0] qword);
      if (qword == QW_CDROP_H || qword == QW_CDROP_C) return 1'b1;
      for (int bank = 0; bank < NUM_SIDES; bank++) begin
        for (int q = 0; q < CNT_QWORDS; q++) begin
          if (qword == counter_qword(bank, CSR_QW_ADDR_W'(q))) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    always_comb begin
      cleared_bytes = '0;
      for (int s = 0; s < CHANNELS; s++) begin
        for (int j = 0; j < s; j++) begin
          if (acc_valid[j] && acc_write[j] && acc_addr[j] == acc_addr[s] && counter_like(
                  acc_addr[s]
              )) begin
            if (|acc_strb[j][3:0]) cleared_bytes[s][31:0] = '1;
            if (|acc_strb[j][7:4]) cleared_bytes[s][63:32] = '1;
          end
        end
      end
    end
  end else begin : g_no_forward
    assign cleared_bytes = '0;
  end

  route_e route_q[CHANNELS];
  logic [CHANNELS-1:0] status_read_q;
  logic [CHANNELS-1:0][63:0] local_rdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < CHANNELS; s++) route_q[s] <= ROUTE_NONE;
      status_read_q <= '0;
      local_rdata_q <= '0;
    end else begin
      for (int s = 0; s < CHANNELS; s++) begin
        route_q[s] <= (acc_valid[s] && !acc_write[s]) ? route[s] : ROUTE_NONE;
        status_read_q[s] <= status_read[s];
        if (acc_valid[s] && !acc_write[s] && route[s] == ROUTE_LOCAL) begin
          local_rdata_q[s] <= local_read(acc_addr[s], status_word, build_word, counter,
                                         drop_counter) & ~cleared_bytes[s];
        end
      end
    end
  end

  // read data select
  logic [CHANNELS-1:0][63:0] contain_bits;

  always_comb begin
    for (int s = 0; s < CHANNELS; s++) begin
      contain_bits[s] = '0;
      if (status_read_q[s]) begin
        contain_bits[s][STATUS_CONTAIN_LSB+:NUM_SIDES] = csr_err.rdata[s][NUM_SIDES-1:0];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < CHANNELS; s++) begin
      logic own_h;
      own_h = side_of(s) == int'(SIDE_H);
      case (route_q[s])
        ROUTE_LOCAL: rdata[s] = local_rdata_q[s] | contain_bits[s];
        ROUTE_XLAT_H: rdata[s] = csr_xlat_h.rdata[s];
        ROUTE_XLAT_C: rdata[s] = csr_xlat_c.rdata[s];
        ROUTE_NPT_H: rdata[s] = csr_npt_h.rdata[s];
        ROUTE_NPT_C: rdata[s] = csr_npt_c.rdata[s];
        ROUTE_ERR: rdata[s] = csr_err.rdata[s];
        ROUTE_TRK: rdata[s] = csr_trk.rdata[s];
        ROUTE_DB_OWN: rdata[s] = own_h ? csr_db_h.rdata[s] : csr_db_c.rdata[s];
        ROUTE_DB_PEER: rdata[s] = own_h ? csr_db_c.rdata[s] : csr_db_h.rdata[s];
        ROUTE_MSIX: rdata[s] = own_h ? csr_msix_h.rdata[s] : csr_msix_c.rdata[s];
        default: rdata[s] = 64'd0;
      endcase
    end
  end

endmodule
