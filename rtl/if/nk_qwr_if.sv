// Half stream into a cut-through queue (FP, FC) or a store-and-forward queue (LP). Lane 0
// is the low half; bridge-made writes into LP use one lane.
interface nk_qwr_if #(
    parameter int unsigned LANES = 1
);
  import nk_pkg::*;

  logic [LANES-1:0] valid;
  logic [LANES-1:0] sop;
  logic [LANES-1:0] eop;
  logic [LANES-1:0][DATA_W-1:0] data;
  logic [LANES-1:0][DW_CNT_W-1:0] dw_count;
  logic [LANES-1:0][10:0] payload_dw;
  // at sop; FP only, bridge-made writes carry no prefix
  pfx_t [LANES-1:0] pfx;

  // at eop
  logic [LANES-1:0] bad;
  logic [LANES-1:0] tracked;

  // LP only; FP and FC are covered by returned credits and never refuse a half
  logic ready;

  modport src(output valid, sop, eop, data, dw_count, payload_dw, pfx, bad, tracked, input ready);
  modport dst(input valid, sop, eop, data, dw_count, payload_dw, pfx, bad, tracked, output ready);
endinterface
