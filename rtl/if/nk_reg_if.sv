// Register accesses from one side's ingress pipeline, applied in the FP write stage. Both
// lanes of a beat are applied in the same cycle, lane 0 first.
interface nk_reg_if #(
    parameter int unsigned LANES = 1
);
  import nk_pkg::*;

  logic [LANES-1:0] valid;
  logic [LANES-1:0] write;
  logic [LANES-1:0][CSR_QW_ADDR_W-1:0] addr;
  logic [LANES-1:0][7:0] strb;
  logic [LANES-1:0][63:0] wdata;

  // one cycle after a read
  logic [LANES-1:0][63:0] rdata;

  modport src(output valid, write, addr, strb, wdata, input rdata);
  modport dst(input valid, write, addr, strb, wdata, output rdata);
endinterface
