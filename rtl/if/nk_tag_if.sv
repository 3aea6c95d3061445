// Tag allocation between an NP queue head and the non-posted tracker of its direction
interface nk_tag_if;
  import nk_pkg::*;

  logic avail;
  logic [TAG_W-1:0] tag;

  // take: the head with this header leaves with tag
  logic take;
  logic [HDR_W-1:0] hdr;
  logic [15:0] orig_req_id;
  logic [PCIE_TAG_W-1:0] orig_tag;

  modport queue(input avail, tag, output take, hdr, orig_req_id, orig_tag);
  modport tracker(output avail, tag, input take, hdr, orig_req_id, orig_tag);
endinterface
