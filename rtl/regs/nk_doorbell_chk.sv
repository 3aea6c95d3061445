// Assertions for nk_doorbell
module nk_doorbell_chk
  import nk_pkg::*;
#(
    parameter int unsigned LANES = 1,
    parameter int unsigned CHANNELS = NUM_SIDES * LANES,
    parameter logic [CSR_QW_ADDR_W-1:0] QW_SPAD = '0,
    parameter int unsigned SPAD_QWORDS = NUM_SPAD / 2
) (
    input logic clk,
    input logic rst_n,
    input logic [CHANNELS-1:0] req,
    input logic [CHANNELS-1:0] write,
    input logic [CHANNELS-1:0][CSR_QW_ADDR_W-1:0] addr,
    input logic [CHANNELS-1:0][7:0] strb,
    input logic [CHANNELS-1:0][63:0] wdata,
    input logic [CHANNELS-1:0][63:0] rdata,
    input logic [NUM_DOORBELL-1:0] ring,
    input logic [NUM_DOORBELL-1:0] db_status,
    input logic [NUM_DOORBELL-1:0] db_mask,
    input logic [NUM_DOORBELL-1:0] db_irq
);

  // a ring always lands, even against a clear
  a_ring_sets :
  assert property (@(posedge clk) disable iff (!rst_n) ring != '0 |=> (db_status & $past(
      ring
  )) == $past(
      ring
  ));

  // a pulse only for a bit that is set and unmasked
  a_irq_active :
  assert property (@(posedge clk) disable iff (!rst_n) (db_irq & ~(db_status & ~db_mask)) == '0);

  // In the x16 build every byte of a scratchpad read that a lower channel of its cycle wrote
  // returns that channel's byte, the highest such channel's where several wrote it.
  function automatic logic spad_qword(input logic [CSR_QW_ADDR_W-1:0] qword);
    return qword >= QW_SPAD && qword < QW_SPAD + CSR_QW_ADDR_W'(SPAD_QWORDS);
  endfunction

  if (LANES > 1) begin : g_order
    for (genvar k = 1; k < CHANNELS; k++) begin : g_read
      logic [63:0] seen_mask;
      logic [63:0] seen_data;

      always_comb begin
        seen_mask = '0;
        seen_data = '0;
        for (int j = 0; j < k; j++) begin
          if (req[j] && write[j] && addr[j] == addr[k]) begin
            for (int b = 0; b < 8; b++) begin
              if (strb[j][b]) begin
                seen_mask[8*b+:8] = '1;
                seen_data[8*b+:8] = wdata[j][8*b+:8];
              end
            end
          end
        end
      end

      // The expectation is kept in flops rather than taken with $past, because Verilator
      // reported the $past form failing on reads whose data was right.
      logic check_q;
      logic [63:0] seen_mask_q;
      logic [63:0] seen_data_q;

      always_ff @(posedge clk) begin
        check_q <= rst_n && req[k] && !write[k] && spad_qword(addr[k]);
        seen_mask_q <= seen_mask;
        seen_data_q <= seen_data;
      end

      a_read_after_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          check_q |-> (rdata[k] & seen_mask_q) == seen_data_q)
      else $error("channel %0d read missed a lower channel's scratchpad write", k);
    end
  end

endmodule

bind nk_doorbell nk_doorbell_chk #(
    .LANES  (LANES),
    .QW_SPAD(QW_SPAD)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(csr.req),
    .write(csr.write),
    .addr(csr.addr),
    .strb(csr.strb),
    .wdata(csr.wdata),
    .rdata(csr.rdata),
    .ring(ring),
    .db_status(db_status),
    .db_mask(db_mask),
    .db_irq(db_irq)
);
