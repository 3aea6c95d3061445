// Egress queues to TX framing: granted halves, the credit charge at sop, and credit state back
interface nk_tx_if #(
    parameter int unsigned LANES = 1
);
  import nk_pkg::*;

  localparam int unsigned CHARGE_W = $clog2(LANES + 1);
  localparam int unsigned CHARGE_DATA_W = CR_DATA_W + LANES - 1;

  // one element per beat half, lane 0 low; data and dw_count are flat so that the 512-bit
  // build keeps its plain vectors
  logic [LANES-1:0] valid;
  logic [LANES-1:0] sop;
  logic [LANES-1:0] eop;
  logic [LANES*DATA_W-1:0] data;
  logic [LANES*DW_CNT_W-1:0] dw_count;
  logic [LANES-1:0] nullify;
  // at sop
  pfx_t [LANES-1:0] pfx;

  // 0 posted, 1 non-posted, 2 completion, and the data credits, of the TLP in each half;
  // charged at sop
  logic [LANES-1:0][1:0] cr_type;
  logic [LANES-1:0][CR_DATA_W-1:0] cr_data;

  // the charges of the beat split by type (TLPs and their data credits), zero off an sop
  logic [2:0][CHARGE_W-1:0] charge;
  logic [2:0][CHARGE_DATA_W-1:0] charge_data;

  // header credits free for one (bit 0) or two (bit 1) grants in this cycle, after all
  // charges made so far
  logic [2:0][LANES-1:0] hdr_ok;
  logic [2:0] data_inf;

  // Data credits that TX framing holds in the next cycle: its count after the charges made so
  // far, the grants and the restores of this cycle, but before the charge of a TLP granted in
  // this cycle. The arbiter takes that charge off and registers the result as data_avail, the
  // data credits free for a grant, so that its credit check starts from a register.
  logic [2:0][CR_DATA_W:0] data_next;
  logic [2:0][CR_DATA_W:0] data_avail;

  // In reset and while the link is down the counts clear. data_next does not show it, and the
  // arbiter clears its register instead, because the link input arrives late and the
  // subtraction after data_next would not fit behind it.
  logic data_clear;

  modport queue(
      output valid, sop, eop, data, dw_count, nullify, pfx, cr_type, cr_data, charge, charge_data,
      output data_avail,
      input hdr_ok, data_next, data_inf, data_clear
  );
  modport frame(
      input valid, sop, eop, data, dw_count, nullify, pfx, cr_type, cr_data, charge, charge_data,
      input data_avail,
      output hdr_ok, data_next, data_inf, data_clear
  );
endinterface
