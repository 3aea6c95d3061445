// Tracked-write descriptors and epoch bookkeeping from the chassis ingress pipeline, up to
// one per lane and cycle. Lane 0 is the older in ingress order.
interface nk_desc_if #(
    parameter int unsigned LANES = 1
);
  import nk_pkg::*;

  // At eop of a good tracked write. The parity is the guest's bit of the parity snapshot,
  // and the write is tracked only if the guest's bit of the enable snapshot was set.
  logic [LANES-1:0] valid;
  logic [LANES-1:0][GUEST_W-1:0] guest;
  logic [LANES-1:0][KEY_W-1:0] key;
  logic [LANES-1:0][PAGE_IDX_W-1:0] page;
  logic [LANES-1:0] parity;

  // write known to be tracked, and a known-tracked write that turned bad at eop
  logic [LANES-1:0] pend_inc;
  logic [LANES-1:0][GUEST_W-1:0] pend_inc_guest;
  logic [LANES-1:0] pend_inc_parity;
  logic [LANES-1:0] pend_drop;
  logic [LANES-1:0][GUEST_W-1:0] pend_drop_guest;
  logic [LANES-1:0] pend_drop_parity;

  // per guest: posted writes between RX framing and the FP write whose snapshot gave that
  // guest parity 0 (bit 0) or parity 1 (bit 1)
  logic [MAX_GUESTS-1:0][1:0] pipe_busy;

  modport src(
      output valid, guest, key, page, parity,
      output pend_inc, pend_inc_guest, pend_inc_parity, pend_drop, pend_drop_guest, pend_drop_parity,
      output pipe_busy
  );
  modport dst(
      input valid, guest, key, page, parity,
      input pend_inc, pend_inc_guest, pend_inc_parity, pend_drop, pend_drop_guest, pend_drop_parity,
      input pipe_busy
  );
endinterface
