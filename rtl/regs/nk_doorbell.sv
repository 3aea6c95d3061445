// Doorbells and scratchpads of one side. Our own side's channel reaches DB_STATUS, DB_MASK
// and the scratchpads; the peer's channel carries only its rings and its accesses to our
// scratchpads, which the register block has already mapped onto the SPAD_OWN offsets.
module nk_doorbell
  import nk_pkg::*;
#(
    parameter side_e SIDE = SIDE_H
) (
    input logic clk,
    input logic rst_n,
    nk_csr_if.slave csr,
    output logic [NUM_DOORBELL-1:0] db_irq
);

  localparam int unsigned OWN = int'(SIDE);
  localparam int unsigned PEER = 1 - int'(SIDE);
  localparam int unsigned SPAD_QWORDS = NUM_SPAD / 2;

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

  // own channel: clear and mask
  logic own_write;
  logic [63:0] own_bytes;
  logic [NUM_DOORBELL-1:0] clear;
  logic [NUM_DOORBELL-1:0] mask_next;

  assign own_write = csr.req[OWN] && csr.write[OWN];
  assign own_bytes = qword_mask(csr.strb[OWN]);

  always_comb begin
    clear = '0;
    mask_next = db_mask;
    if (own_write && csr.addr[OWN] == QW_STATUS_MASK) begin
      clear = csr.wdata[OWN][31:0] & own_bytes[31:0];
      mask_next = (db_mask & ~own_bytes[63:32]) | (csr.wdata[OWN][63:32] & own_bytes[63:32]);
    end
  end

  // peer channel: ring
  logic [NUM_DOORBELL-1:0] ring;

  always_comb begin
    ring = '0;
    if (csr.req[PEER] && csr.write[PEER] && csr.addr[PEER] == QW_RING) begin
      ring = csr.wdata[PEER][31:0] & byte_mask(csr.strb[PEER][3:0]);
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

  // scratchpads, host channel first
  logic [NUM_SPAD-1:0][31:0] spad_next;

  always_comb begin
    spad_next = spad;
    for (int s = 0; s < NUM_SIDES; s++) begin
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
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.rdata <= '0;
    end else begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        logic [63:0] word;
        word = '0;
        if (s == OWN && csr.addr[s] == QW_STATUS_MASK) word = {db_mask, db_status};
        for (int q = 0; q < SPAD_QWORDS; q++) begin
          if (csr.addr[s] == QW_SPAD + CSR_QW_ADDR_W'(q)) word = {spad[2*q+1], spad[2*q]};
        end
        csr.rdata[s] <= (csr.req[s] && !csr.write[s]) ? word : 64'd0;
      end
    end
  end

endmodule
