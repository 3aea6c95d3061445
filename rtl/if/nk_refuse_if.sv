// Forwarded request flushed from an NP queue toward a contained side, to be answered with
// UR by the local request unit of the requester's side
interface nk_refuse_if;
  import nk_pkg::*;

  logic valid;
  logic ready;
  logic [HDR_W-1:0] hdr;
  logic [15:0] orig_req_id;
  logic [PCIE_TAG_W-1:0] orig_tag;

  modport src(output valid, hdr, orig_req_id, orig_tag, input ready);
  modport dst(input valid, hdr, orig_req_id, orig_tag, output ready);
endinterface
