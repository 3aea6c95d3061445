// Ingress pipeline beat, from RX framing down the translation and completion paths. Each
// field indexed by lane belongs to one half of the beat; lane 0 is the low half.
interface nk_ing_if #(
    parameter int unsigned LANES = 1
);
  import nk_pkg::*;

  logic [LANES-1:0] valid;
  logic [LANES-1:0] sop;
  logic [LANES-1:0] eop;
  logic [LANES-1:0][DATA_W-1:0] data;
  logic [LANES-1:0][DW_CNT_W-1:0] dw_count;

  // at eop: payload length wrong or link dropped mid-TLP
  logic [LANES-1:0] bad;

  // at sop
  tlp_hdr_t [LANES-1:0] hdr;
  logic [LANES-1:0][10:0] payload_dw;
  logic [LANES-1:0] reg_hit;
  logic [LANES-1:0] hdr_err;
  err_type_e [LANES-1:0] hdr_err_type;

  // End-End prefix dword as received beside the header
  logic [LANES-1:0] pfx_valid;
  logic [LANES-1:0][PFX_W-1:0] pfx;

  // every guest's epoch parity and own tracking enable, snapshotted at RX cycle 1 for the
  // whole beat
  logic [MAX_GUESTS-1:0] parity;
  logic [MAX_GUESTS-1:0] track_en;

  modport src(
      output valid, sop, eop, data, dw_count, bad, hdr, payload_dw, reg_hit, hdr_err, hdr_err_type,
      output pfx_valid, pfx, parity, track_en
  );
  modport dst(
      input valid, sop, eop, data, dw_count, bad, hdr, payload_dw, reg_hit, hdr_err, hdr_err_type,
      input pfx_valid, pfx, parity, track_en
  );
endinterface
