// Egress queue types and sizes
package nk_egress_pkg;
  import nk_pkg::*;

  // queues of one TX port
  localparam int unsigned NUM_QUEUES = 5;
  localparam int unsigned Q_FP = 0;
  localparam int unsigned Q_LP = 1;
  localparam int unsigned Q_NP = 2;
  localparam int unsigned Q_FC = 3;
  localparam int unsigned Q_LC = 4;

  // credit types as on nk_tx_if
  localparam logic [1:0] CR_P = 2'd0;
  localparam logic [1:0] CR_NP = 2'd1;
  localparam logic [1:0] CR_CPL = 2'd2;

  // flop queues and the TLP bound of LP
  localparam int unsigned LC_ENTRIES = 4;
  localparam int unsigned LP_MSG_ENTRIES = 4;
  localparam int unsigned LP_TLPS = 32;
  localparam int unsigned FC_TLPS = RX_CPL_HDR_CREDITS;

  // TLP counters; a queue never holds half their range
  typedef logic [STAMP_W-1:0] count_t;

  // One beat as stored and sent. need is the TLP's data credits, kept on every beat. tracked
  // marks a tracked write in FP and an MSI-X message in LP.
  typedef struct packed {
    logic sop;
    logic eop;
    logic bad;
    logic tracked;
    logic [CR_DATA_W-1:0] need;
    logic [DW_CNT_W-1:0] dw_count;
    logic [DATA_W-1:0] data;
  } beat_t;

  // one-beat TLP of a header and up to two data dwords
  typedef struct packed {
    logic [1:0] data_dw;
    logic [63:0] data;
    logic [HDR_W-1:0] hdr;
  } short_tlp_t;

  function automatic beat_t short_beat(input short_tlp_t tlp);
    beat_t beat;
    beat = '0;
    beat.sop = 1'b1;
    beat.eop = 1'b1;
    beat.need = (tlp.data_dw != 2'd0) ? CR_DATA_W'(1) : '0;
    beat.dw_count = DW_CNT_W'(HDR_SLOT_DW) + DW_CNT_W'(tlp.data_dw);
    beat.data[HDR_W-1:0] = tlp.hdr;
    beat.data[HDR_W+:64] = tlp.data;
    return beat;
  endfunction

endpackage
