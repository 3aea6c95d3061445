// Behavioural model of the ASAP7 register file fakeregfile_64x64, for gate-level simulation only.
// The Liberty view gives no read-enable or mask polarity, so we take both as active high and let
// the output hold while ren_in is low, as the RTL wrapper does.
module fakeregfile_64x64 (
    input logic rclk,
    input logic ren_in,
    input logic [5:0] raddr_in,
    output logic [63:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [5:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);

  logic [63:0] mem[64];

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Both clocks are the same net in this design, so a read of the row being written is flagged.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
      if (wen_in && waddr_in == raddr_in) rdata_out <= 'x;
    end
  end

endmodule
