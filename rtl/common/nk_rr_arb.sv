// Round-robin arbiter; the last grant moves to lowest priority when advance is set
module nk_rr_arb #(
    parameter int unsigned N = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic advance,
    output logic [N-1:0] grant
);

  logic [N-1:0] mask;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req = req & mask;
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant = req & (~req + 1'b1);
  assign grant = (masked_req != '0) ? masked_grant : plain_grant;

  // mask keeps the requesters above the last grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (advance && grant != '0) begin
      mask <= ~((grant << 1) - 1'b1) & ~grant;
    end
  end

endmodule
