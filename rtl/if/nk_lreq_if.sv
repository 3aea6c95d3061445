// Non-posted requests answered by the bridge itself, into the local request queue, up to one
// per lane and cycle, lane 0 first
interface nk_lreq_if #(
    parameter int unsigned LANES = 1
);
  import nk_pkg::*;

  logic [LANES-1:0] valid;
  logic [LANES-1:0][2:0] status;
  // register read; its data arrives on the register port one cycle later
  logic [LANES-1:0] reg_read;
  tlp_hdr_t [LANES-1:0] hdr;

  modport src(output valid, status, reg_read, hdr);
  modport dst(input valid, status, reg_read, hdr);
endinterface
