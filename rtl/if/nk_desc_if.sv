// Tracked-write descriptors and epoch bookkeeping from the chassis ingress pipeline
interface nk_desc_if;
  import nk_pkg::*;

  // at eop of a good tracked write
  logic valid;
  logic [KEY_W-1:0] key;
  logic [PAGE_IDX_W-1:0] page;
  logic parity;

  // write known to be tracked, and a known-tracked write that turned bad at eop
  logic pend_inc;
  logic pend_inc_parity;
  logic pend_drop;
  logic pend_drop_parity;

  // posted writes of each parity between RX framing and the FP write
  logic [1:0] pipe_busy;

  modport src(
      output valid, key, page, parity, pend_inc, pend_inc_parity, pend_drop, pend_drop_parity,
      pipe_busy
  );
  modport dst(
      input valid, key, page, parity, pend_inc, pend_inc_parity, pend_drop, pend_drop_parity,
      pipe_busy
  );
endinterface
