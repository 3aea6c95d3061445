// Egress queues to TX framing: granted beats, the credit charge at sop, and credit state back
interface nk_tx_if;
  import nk_pkg::*;

  logic valid;
  logic sop;
  logic eop;
  logic [DATA_W-1:0] data;
  logic [DW_CNT_W-1:0] dw_count;
  logic nullify;

  // 0 posted, 1 non-posted, 2 completion; charged at sop
  logic [1:0] cr_type;
  logic [CR_DATA_W-1:0] cr_data;

  // the same charge split by type, zero for the other types and off an sop
  logic [2:0] charge;
  logic [2:0][CR_DATA_W-1:0] charge_data;

  // credits free for a grant next cycle, after all charges made so far
  logic [2:0] hdr_ok;
  logic [2:0][CR_DATA_W:0] data_avail;
  logic [2:0] data_inf;

  modport queue(
      output valid, sop, eop, data, dw_count, nullify, cr_type, cr_data, charge, charge_data,
      input hdr_ok, data_avail, data_inf
  );
  modport frame(
      input valid, sop, eop, data, dw_count, nullify, cr_type, cr_data, charge, charge_data,
      output hdr_ok, data_avail, data_inf
  );
endinterface
