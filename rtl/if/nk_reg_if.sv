// Register access from one side's ingress pipeline, applied in the FP write stage
interface nk_reg_if;
  import nk_pkg::*;

  logic valid;
  logic write;
  logic [CSR_QW_ADDR_W-1:0] addr;
  logic [7:0] strb;
  logic [63:0] wdata;

  // one cycle after a read
  logic [63:0] rdata;

  modport src(output valid, write, addr, strb, wdata, input rdata);
  modport dst(input valid, write, addr, strb, wdata, output rdata);
endinterface
