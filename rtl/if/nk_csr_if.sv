// Register bus from the register block to a unit that owns registers. One channel per side,
// both may be active in one cycle; the unit applies the host channel first.
interface nk_csr_if;
  import nk_pkg::*;

  logic [NUM_SIDES-1:0] req;
  logic [NUM_SIDES-1:0] write;
  logic [NUM_SIDES-1:0][CSR_QW_ADDR_W-1:0] addr;
  logic [NUM_SIDES-1:0][7:0] strb;
  logic [NUM_SIDES-1:0][63:0] wdata;

  // one cycle after req
  logic [NUM_SIDES-1:0][63:0] rdata;

  modport master(output req, write, addr, strb, wdata, input rdata);
  modport slave(input req, write, addr, strb, wdata, output rdata);
endinterface
