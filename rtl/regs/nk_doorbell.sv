// Doorbells and scratchpads of one side. Our own side's channels reach DB_STATUS, DB_MASK
// and the scratchpads; the peer's channels carry only its rings and its accesses to our
// scratchpads, which the register block has already mapped onto the SPAD_OWN offsets. A
// ring wins over a clear of the same bit in one cycle, whatever their channels.
module nk_doorbell
  import nk_pkg::*;
#(
    parameter side_e SIDE = SIDE_H,
    parameter int unsigned LANES = 1
) (
    input logic clk,
    input logic rst_n,
    nk_csr_if.slave csr,
    output logic [NUM_DOORBELL-1:0] db_irq
);

  localparam int unsigned OWN = int'(SIDE);
  localparam int unsigned PEER = 1 - int'(SIDE);
  localparam int unsigned SPAD_QWORDS = NUM_SPAD / 2;
  localparam int unsigned CHANNELS = NUM_SIDES * LANES;

  // a read sees the writes of lower channels in its cycle in the x16 build only
  localparam bit FORWARD = LANES > 1;

  // an interface built for another lane count would drop channels without a word
  if (csr.CHANNELS != CHANNELS) begin : g_csr_lanes
    $error("nk_doorbell: csr carries %0d channels, LANES gives %0d", csr.CHANNELS, CHANNELS);
  end

  localparam logic [CSR_QW_ADDR_W-1:0] QW_STATUS_MASK = CSR_QW_ADDR_W'(RB_DOORBELL >> 3);
  localparam logic [CSR_QW_ADDR_W-1:0] QW_RING = CSR_QW_ADDR_W'((RB_DOORBELL + 16'h0008) >> 3);
  localparam logic [CSR_QW_ADDR_W-1:0] QW_SPAD = CSR_QW_ADDR_W'((RB_DOORBELL + 16'h0020) >> 3);

  logic [NUM_DOORBELL-1:0] db_status;
  logic [NUM_DOORBELL-1:0] db_mask;
  logic [NUM_SPAD-1:0][31:0] spad;

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = {8{strb[b]}};
    return result;
  endfunction

  function automatic logic [63:0] qword_mask(input logic [7:0] strb);
    return {byte_mask(strb[7:4]), byte_mask(strb[3:0])};
  endfunction

  function automatic logic own_channel(input int unsigned channel);
    return channel / LANES == OWN;
  endfunction

  // own channels: clear and mask, lane 0 first
  logic [NUM_DOORBELL-1:0] clear;
  logic [NUM_DOORBELL-1:0] mask_next;

  always_comb begin
    clear = '0;
    mask_next = db_mask;
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned own;
      logic [63:0] own_bytes;
      own = OWN * LANES + lane;
      own_bytes = qword_mask(csr.strb[own]);
      if (csr.req[own] && csr.write[own] && csr.addr[own] == QW_STATUS_MASK) begin
        clear |= csr.wdata[own][31:0] & own_bytes[31:0];
        mask_next = (mask_next & ~own_bytes[63:32]) | (csr.wdata[own][63:32] & own_bytes[63:32]);
      end
    end
  end

  // peer channels: rings
  logic [NUM_DOORBELL-1:0] ring;

  always_comb begin
    ring = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned peer;
      peer = PEER * LANES + lane;
      if (csr.req[peer] && csr.write[peer] && csr.addr[peer] == QW_RING) begin
        ring |= csr.wdata[peer][31:0] & byte_mask(csr.strb[peer][3:0]);
      end
    end
  end

  // a ring wins over a clear of the same bit
  logic [NUM_DOORBELL-1:0] status_next;
  logic [NUM_DOORBELL-1:0] active;
  logic [NUM_DOORBELL-1:0] active_next;

  assign status_next = (db_status & ~clear) | ring;
  assign active = db_status & ~db_mask;
  assign active_next = status_next & ~mask_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      db_status <= '0;
      db_mask <= '0;
      db_irq <= '0;
    end else begin
      db_status <= status_next;
      db_mask <= mask_next;
      // a bit cleared and rung again in one cycle counts as newly set
      db_irq <= active_next & (~active | (ring & clear));
    end
  end

  // scratchpads in channel order
  logic [NUM_SPAD-1:0][31:0] spad_next;

  always_comb begin
    spad_next = spad;
    for (int s = 0; s < CHANNELS; s++) begin
      logic [63:0] bytes;
      bytes = qword_mask(csr.strb[s]);
      for (int q = 0; q < SPAD_QWORDS; q++) begin
        if (csr.req[s] && csr.write[s] && csr.addr[s] == QW_SPAD + CSR_QW_ADDR_W'(q)) begin
          {spad_next[2*q+1], spad_next[2*q]} = ({spad_next[2*q+1], spad_next[2*q]} & ~bytes) |
              (csr.wdata[s] & bytes);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spad <= '0;
    end else begin
      spad <= spad_next;
    end
  end

  // read data, taken before this cycle's writes
  logic [CHANNELS-1:0][63:0] read_word;
  logic [CHANNELS-1:0][63:0] seen_word;

  always_comb begin
    for (int s = 0; s < CHANNELS; s++) begin
      read_word[s] = '0;
      if (own_channel(s) && csr.addr[s] == QW_STATUS_MASK) read_word[s] = {db_mask, db_status};
      for (int q = 0; q < SPAD_QWORDS; q++) begin
        if (csr.addr[s] == QW_SPAD + CSR_QW_ADDR_W'(q)) read_word[s] = {spad[2*q+1], spad[2*q]};
      end
    end
  end

  // A read sees the writes of lower channels in its cycle: the own side's clears and mask
  // writes, the peer's rings and both sides' scratchpad writes, applied after the read select.
  if (FORWARD) begin : g_forward
    function automatic logic [63:0] seen_write(
        input logic [63:0] word, input logic own_read, input logic [CSR_QW_ADDR_W-1:0] qword,
        input logic own_write, input logic [CSR_QW_ADDR_W-1:0] write_qword,
        input logic [63:0] data, input logic [7:0] strb);
      logic [63:0] result;
      logic [63:0] bytes;
      result = word;
      bytes  = qword_mask(strb);
      if (own_read && qword == QW_STATUS_MASK) begin
        if (own_write && write_qword == QW_STATUS_MASK) begin
          result[31:0]  = word[31:0] & ~(data[31:0] & bytes[31:0]);
          result[63:32] = (word[63:32] & ~bytes[63:32]) | (data[63:32] & bytes[63:32]);
        end
        if (!own_write && write_qword == QW_RING) begin
          result[31:0] = word[31:0] | (data[31:0] & bytes[31:0]);
        end
      end
      for (int q = 0; q < SPAD_QWORDS; q++) begin
        if (qword == QW_SPAD + CSR_QW_ADDR_W'(q) && write_qword == qword) begin
          result = (word & ~bytes) | (data & bytes);
        end
      end
      return result;
    endfunction

    // a ring that a later channel's clear meets still reads set
    logic [CHANNELS-1:0][NUM_DOORBELL-1:0] rung_before;

    always_comb begin
      rung_before = '0;
      for (int s = 0; s < CHANNELS; s++) begin
        for (int j = 0; j < s; j++) begin
          if (!own_channel(j) && csr.req[j] && csr.write[j] && csr.addr[j] == QW_RING) begin
            rung_before[s] |= csr.wdata[j][31:0] & byte_mask(csr.strb[j][3:0]);
          end
        end
      end
    end

    always_comb begin
      for (int s = 0; s < CHANNELS; s++) begin
        logic [63:0] word;
        word = read_word[s];
        for (int j = 0; j < s; j++) begin
          if (csr.req[j] && csr.write[j]) begin
            word = seen_write(
              word,
              own_channel(
                s
              ),
              csr.addr[s],
              own_channel(
                j
              ),
              csr.addr[j],
              csr.wdata[j],
              csr.strb[j]
            );
          end
        end
        if (own_channel(s) && csr.addr[s] == QW_STATUS_MASK) word[31:0] |= rung_before[s];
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
