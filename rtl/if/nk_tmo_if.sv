// Timeout completion request from a non-posted tracker to the requester's local request unit
interface nk_tmo_if;
  import nk_pkg::*;

  logic valid;
  logic ready;
  logic [15:0] req_id;
  logic [PCIE_TAG_W-1:0] tag;
  logic [2:0] tc;
  logic [2:0] attr;
  logic [12:0] byte_count;
  logic [6:0] lower_addr;

  modport src(output valid, req_id, tag, tc, attr, byte_count, lower_addr, input ready);
  modport dst(input valid, req_id, tag, tc, attr, byte_count, lower_addr, output ready);
endinterface
