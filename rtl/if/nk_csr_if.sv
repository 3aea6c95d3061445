// Register bus from the register block to a unit that owns registers. One channel per side
// and lane, numbered side * LANES + lane (host low, host high, chassis low, chassis high).
// Any of them may be active in one cycle, and the unit applies them in channel order, so a
// read sees every write of a lower channel in the same cycle.
interface nk_csr_if #(
    parameter int unsigned LANES = 1
);
  import nk_pkg::*;

  localparam int unsigned CHANNELS = NUM_SIDES * LANES;

  logic [CHANNELS-1:0] req;
  logic [CHANNELS-1:0] write;
  logic [CHANNELS-1:0][CSR_QW_ADDR_W-1:0] addr;
  logic [CHANNELS-1:0][7:0] strb;
  logic [CHANNELS-1:0][63:0] wdata;

  // one cycle after req
  logic [CHANNELS-1:0][63:0] rdata;

  modport master(output req, write, addr, strb, wdata, input rdata);
  modport slave(input req, write, addr, strb, wdata, output rdata);
endinterface
