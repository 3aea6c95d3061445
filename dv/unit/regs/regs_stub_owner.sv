// Stand-in for a unit that owns registers: answers reads with a tag of the block, channel and
// address, and keeps the last write and a count of requests per channel.
module regs_stub_owner
  import nk_pkg::*;
#(
    parameter logic [7:0] BLOCK = 8'h00,
    parameter int unsigned LANES = 1
) (
    input logic clk,
    input logic rst_n,
    nk_csr_if.slave csr
);

  localparam int unsigned CHANNELS = NUM_SIDES * LANES;

  logic [CHANNELS-1:0][CSR_QW_ADDR_W-1:0] last_addr;
  logic [CHANNELS-1:0][63:0] last_wdata;
  logic [CHANNELS-1:0][7:0] last_strb;
  int unsigned writes[CHANNELS];
  int unsigned reads[CHANNELS];

  // the lane shows in the top nibble of the marker, which reads 0x5A5A for lane 0
  function automatic logic [63:0] signature(input int channel,
                                            input logic [CSR_QW_ADDR_W-1:0] addr);
    return {BLOCK, 8'(channel / LANES), 4'(5 + channel % LANES), 12'hA5A, 19'd0, addr};
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.rdata <= '0;
      for (int s = 0; s < CHANNELS; s++) begin
        writes[s] <= 0;
        reads[s]  <= 0;
      end
    end else begin
      for (int s = 0; s < CHANNELS; s++) begin
        csr.rdata[s] <= '0;
        if (csr.req[s]) begin
          last_addr[s] <= csr.addr[s];
          if (csr.write[s]) begin
            last_wdata[s] <= csr.wdata[s];
            last_strb[s] <= csr.strb[s];
            writes[s] <= writes[s] + 1;
          end else begin
            csr.rdata[s] <= signature(s, csr.addr[s]);
            reads[s] <= reads[s] + 1;
          end
        end
      end
    end
  end

endmodule
