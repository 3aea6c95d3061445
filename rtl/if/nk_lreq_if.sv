// Non-posted request answered by the bridge itself, into the local request queue
interface nk_lreq_if;
  import nk_pkg::*;

  logic valid;
  logic [2:0] status;
  // register read; its data arrives on the register port one cycle later
  logic reg_read;
  tlp_hdr_t hdr;

  modport src(output valid, status, reg_read, hdr);
  modport dst(input valid, status, reg_read, hdr);
endinterface
