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

  // Start test of a two-lane queue, for the TLP at position p of its head and output half h
  // ([p][h]). A TLP may start when the halves it needs in this beat are at the head and the
  // rest can follow. That holds for a one-half TLP, and for a TLP written whole whose last
  // half is at the head or whose first four halves (three when it starts in the high half)
  // are held, counting those read from the banks in the last cycle, since the banks then keep
  // up at two halves per cycle. It also holds while nothing is in the banks or goes into them
  // in this cycle, because every later half then comes through the bypass a cycle after it is
  // written and the buffer never fills again behind the TLP. A TLP starting in the high half
  // behind another queue's TLP takes one half of its queue in the beat, so there the buffer
  // must also keep a place free after this cycle's pushes.
  function automatic logic [1:0][1:0] half_q_start(
      input logic [3:0] valid, input beat_t [3:0] halves, input logic [2:0] held,
      input logic bypass_only, input logic room_after_one, input count_t done);
    logic [1:0][1:0] result;
    for (int p = 0; p < 2; p++) begin
      logic sop;
      logic single;
      logic end_seen;
      logic whole_low;
      logic whole_high;
      sop = valid[p] && halves[p].sop;
      single = halves[p].eop;
      end_seen = 1'b0;
      for (int k = p; k < 4; k++) end_seen |= valid[k] && halves[k].eop;
      whole_low = done > count_t'(p) && (held >= 3'(p + 4) || end_seen);
      whole_high = done > count_t'(p) && (held >= 3'(p + 3) || end_seen);
      result[p][0] = sop && (single ? valid[p] : valid[p+1]) &&
          (single || bypass_only || whole_low);
      result[p][1] = sop && (single || whole_high || (bypass_only && (p == 1 || room_after_one)));
    end
    return result;
  endfunction

endpackage
