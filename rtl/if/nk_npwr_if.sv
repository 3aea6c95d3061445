// Forwarded non-posted requests into the NP queue, header only, up to one per lane and
// cycle, lane 0 first
interface nk_npwr_if #(
    parameter int unsigned LANES = 1
);
  import nk_pkg::*;

  logic [LANES-1:0] valid;
  logic [LANES-1:0][HDR_W-1:0] hdr;
  logic [LANES-1:0][15:0] orig_req_id;
  logic [LANES-1:0][PCIE_TAG_W-1:0] orig_tag;
  pfx_t [LANES-1:0] pfx;

  modport src(output valid, hdr, orig_req_id, orig_tag, pfx);
  modport dst(input valid, hdr, orig_req_id, orig_tag, pfx);
endinterface
