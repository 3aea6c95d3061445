// Completion path of the non-posted tracker, five register stages from the ingress beat to
// the FC write. Stage 1 takes the entry and the progress of a split read from their RAMs,
// stage 2 forwards newer writes into them and compares, and stage 3 decides against the tag
// flags, serialized with expiries there. A forwarded completion advances or releases its tag
// only at a good last beat.
module nk_npt_match
  import nk_pkg::*;
  import nk_npt_pkg::*;
#(
    parameter  int unsigned TAGS  = 256,
    localparam int unsigned IDX_W = $clog2(TAGS)
) (
    input logic clk,
    input logic rst_n,

    // completion beats
    input logic in_valid,
    input logic in_sop,
    input logic in_eop,
    input logic [DATA_W-1:0] in_data,
    input logic [DW_CNT_W-1:0] in_dw_count,
    input logic in_bad,
    input tlp_kind_e in_kind,
    input logic [PCIE_TAG_W-1:0] in_tag,
    input logic [15:0] in_req_id,
    input logic [2:0] in_status,
    input logic in_has_data,
    input logic [11:0] in_byte_count,
    input logic [LA_W-1:0] in_lower_addr,
    input logic [10:0] in_payload_dw,
    input logic in_hdr_err,
    /* verilator lint_off UNUSEDSIGNAL */
    /* slang lint_off unused-port */
    // RX framing reports a completion refused at its header, so the type is not needed
    input err_type_e in_hdr_err_type,
    /* slang lint_on unused-port */
    /* verilator lint_on UNUSEDSIGNAL */

    // completer ID on the requester's side
    input logic [15:0] cpl_id,

    // entry and progress RAMs, and whether the tag has progress of its own
    output logic rd_en,
    output logic [IDX_W-1:0] rd_tag,
    input match_word_t rd_word,
    input progress_t rd_progress,
    output logic [IDX_W-1:0] progress_tag,
    input logic progress_flag,

    // allocation, which writes the entry RAM
    input logic alloc_valid,
    input logic [IDX_W-1:0] alloc_tag,
    input npt_entry_t alloc_entry,

    // tag flags
    output logic [IDX_W-1:0] head_tag,
    output logic [IDX_W-1:0] state_tag,
    input logic state_live,
    input logic state_quar,
    output logic busy_set,
    output logic busy_clear,
    output logic release_valid,
    input logic expire_valid,
    input logic [IDX_W-1:0] expire_tag,

    // progress of a split read
    output logic commit_valid,
    output progress_t commit_progress,

    // forwarded beats
    output logic out_valid,
    output logic out_sop,
    output logic out_eop,
    output logic [DATA_W-1:0] out_data,
    output logic [DW_CNT_W-1:0] out_dw_count,
    output logic [10:0] out_payload_dw,
    output logic out_bad,

    // drops and errors
    output logic event_valid,
    output err_type_e event_type,
    output logic [HDR_W-1:0] event_hdr,
    output logic drop_valid,
    output logic [10:0] drop_payload_dw,
    output logic late_inc,
    output logic unexp_inc
);

  typedef struct packed {
    logic valid;
    logic sop;
    logic eop;
    logic [DATA_W-1:0] data;
    logic [DW_CNT_W-1:0] dw_count;
    logic bad;
    logic [10:0] payload_dw;
  } beat_t;

  // header facts for the decision, valid on the first beat
  typedef struct packed {
    logic unsup;
    logic hdr_err;
    logic [IDX_W-1:0] tag;
    logic tag_high;
    logic status_err;
    logic last;
    logic [BC_W-1:0] next_byte_count;
    logic [LA_W-1:0] next_lower_addr;
  } head_t;

  // header facts compared with the entry
  typedef struct packed {
    logic [15:0] req_id;
    logic has_data;
    logic length_ok;
    logic [BC_W-1:0] byte_count;
    logic [LA_W-1:0] lower_addr;
  } check_t;

  // stage 0, completion beats only
  logic in_cpl;
  logic cur_cpl;
  logic beat_cpl;

  assign in_cpl   = in_kind == TK_CPL || in_kind == TK_CPL_UNSUP;
  assign beat_cpl = in_valid && (in_sop ? in_cpl : cur_cpl);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_cpl <= 1'b0;
    end else if (in_valid && in_sop) begin
      cur_cpl <= in_cpl;
    end
  end

  assign rd_en  = in_valid && in_sop && in_cpl;
  assign rd_tag = in_tag[IDX_W-1:0];

  // stage 1
  beat_t s1_beat;
  logic s1_unsup;
  logic s1_hdr_err;
  logic [PCIE_TAG_W-1:0] s1_tag;
  logic [15:0] s1_req_id;
  logic [2:0] s1_status;
  logic s1_has_data;
  logic [11:0] s1_byte_count;
  logic [LA_W-1:0] s1_lower_addr;
  head_t s1_head;
  check_t s1_check;
  npt_entry_t s1_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_beat.valid <= 1'b0;
    end else begin
      s1_beat.valid <= beat_cpl;
    end
  end

  always_ff @(posedge clk) begin
    s1_beat.sop <= in_sop;
    s1_beat.eop <= in_eop;
    s1_beat.data <= in_data;
    s1_beat.dw_count <= in_dw_count;
    s1_beat.bad <= in_bad;
    if (in_valid && in_sop) s1_beat.payload_dw <= in_payload_dw;
    s1_unsup <= in_kind == TK_CPL_UNSUP;
    s1_hdr_err <= in_hdr_err;
    s1_tag <= in_tag;
    s1_req_id <= in_req_id;
    s1_status <= in_status;
    s1_has_data <= in_has_data;
    s1_byte_count <= in_byte_count;
    s1_lower_addr <= in_lower_addr;
  end

  // Header arithmetic uses the completion's own byte count and lower address. They must
  // equal the entry's for the result to be used, so the entry compare can wait for stage 2.
  always_comb begin
    logic [BC_W-1:0] span;
    logic [  BC_W:0] span_over;

    s1_check.req_id = s1_req_id;
    s1_check.has_data = s1_has_data;
    s1_check.byte_count = (s1_byte_count == '0) ? BC_W'(4096) : BC_W'(s1_byte_count);
    s1_check.lower_addr = s1_lower_addr;

    span = {s1_beat.payload_dw[10:0], 2'b00} - BC_W'(s1_lower_addr[1:0]);
    span_over = {1'b0, s1_check.byte_count} + (BC_W + 1)'(4);
    s1_check.length_ok = s1_beat.payload_dw != '0 && (BC_W + 1)'(span) < span_over;

    s1_head.unsup = s1_unsup;
    s1_head.hdr_err = s1_hdr_err;
    s1_head.tag = s1_tag[IDX_W-1:0];
    s1_head.tag_high = s1_tag[PCIE_TAG_W-1:IDX_W] != '0;
    s1_head.status_err = s1_status != CPL_SC;
    s1_head.last = span >= s1_check.byte_count;
    s1_head.next_byte_count = s1_check.byte_count - span;
    s1_head.next_lower_addr = {s1_lower_addr[6:2] + s1_beat.payload_dw[4:0], 2'b00};
  end

  // The RAMs return unknown data for the address written in the read cycle. The flag is read
  // here, so it already counts the writes of that cycle.
  logic last_alloc_valid;
  logic [IDX_W-1:0] last_alloc_tag;
  npt_entry_t last_alloc_entry;
  logic last_commit_valid;
  logic [IDX_W-1:0] last_commit_tag;
  progress_t last_commit_progress;
  npt_entry_t s1_base;
  progress_t s1_progress;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_alloc_valid  <= 1'b0;
      last_commit_valid <= 1'b0;
    end else begin
      last_alloc_valid  <= alloc_valid;
      last_commit_valid <= commit_valid;
    end
  end

  always_ff @(posedge clk) begin
    last_alloc_tag <= alloc_tag;
    last_alloc_entry <= alloc_entry;
    last_commit_tag <= state_tag;
    last_commit_progress <= commit_progress;
  end

  assign progress_tag = s1_head.tag;
  assign s1_base = (last_alloc_valid && last_alloc_tag == s1_head.tag) ? last_alloc_entry :
      from_match_word(
      rd_word
  );
  assign s1_progress = (last_commit_valid && last_commit_tag == s1_head.tag) ?
      last_commit_progress : rd_progress;

  always_comb begin
    s1_entry = s1_base;
    if (progress_flag) begin
      s1_entry.byte_count = s1_progress.byte_count;
      s1_entry.lower_addr = s1_progress.lower_addr;
    end
  end

  // stage 2
  beat_t s2_beat;
  head_t s2_head;
  check_t s2_check;
  npt_entry_t s2_ram_entry;
  npt_entry_t s2_entry;
  logic s2_rid_ok;
  logic s2_seq_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_beat.valid <= 1'b0;
    end else begin
      s2_beat.valid <= s1_beat.valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_beat.sop <= s1_beat.sop;
    s2_beat.eop <= s1_beat.eop;
    s2_beat.data <= s1_beat.data;
    s2_beat.dw_count <= s1_beat.dw_count;
    s2_beat.bad <= s1_beat.bad;
    s2_beat.payload_dw <= s1_beat.payload_dw;
    s2_head <= s1_head;
    s2_check <= s1_check;
    s2_ram_entry <= s1_entry;
  end

  // forwarding, youngest first: this cycle's commit, this cycle's allocation, last cycle's
  // writes

  // the entry as the match stage leaves it, the commit of this cycle
  npt_entry_t next_entry;

  // The commit of this cycle is decided late, so both candidates are compared and the commit
  // selects between the results.
  npt_entry_t s2_older_entry;
  logic s2_commit_hit;

  function automatic logic [1:0] entry_checks(
      input logic [15:0] xlat_rid, input logic [BC_W-1:0] byte_count,
      input logic [LA_W-1:0] lower_addr, input check_t check);
    logic rid_ok;
    logic seq_ok;
    rid_ok = xlat_rid == check.req_id;
    seq_ok = check.has_data && check.length_ok && byte_count == check.byte_count &&
        lower_addr == check.lower_addr;
    return {rid_ok, seq_ok};
  endfunction

  always_comb begin
    s2_older_entry = s2_ram_entry;
    if (last_alloc_valid && last_alloc_tag == s2_head.tag) s2_older_entry = last_alloc_entry;
    if (last_commit_valid && last_commit_tag == s2_head.tag) begin
      s2_older_entry.byte_count = last_commit_progress.byte_count;
      s2_older_entry.lower_addr = last_commit_progress.lower_addr;
    end
    if (alloc_valid && alloc_tag == s2_head.tag) s2_older_entry = alloc_entry;
  end

  assign s2_commit_hit = commit_valid && state_tag == s2_head.tag;
  assign s2_entry = s2_commit_hit ? next_entry : s2_older_entry;
  assign {s2_rid_ok, s2_seq_ok} = s2_commit_hit ? entry_checks(
      next_entry.xlat_rid, next_entry.byte_count, next_entry.lower_addr, s2_check
  ) : entry_checks(
      s2_older_entry.xlat_rid, s2_older_entry.byte_count, s2_older_entry.lower_addr, s2_check
  );

  // stage 3
  beat_t s3_beat;
  head_t s3_head;
  npt_entry_t s3_entry;
  logic s3_rid_ok;
  logic s3_seq_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_beat.valid <= 1'b0;
    end else begin
      s3_beat.valid <= s2_beat.valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_beat.sop <= s2_beat.sop;
    s3_beat.eop <= s2_beat.eop;
    s3_beat.data <= s2_beat.data;
    s3_beat.dw_count <= s2_beat.dw_count;
    s3_beat.bad <= s2_beat.bad;
    s3_beat.payload_dw <= s2_beat.payload_dw;
    s3_head <= s2_head;
    s3_entry <= s2_entry;
    s3_rid_ok <= s2_rid_ok;
    s3_seq_ok <= s2_seq_ok;
  end

  // completion in progress, from its first beat to its last
  logic cur_fwd;
  logic [IDX_W-1:0] cur_tag;
  logic cur_release;
  logic cur_status_err;
  logic [HDR_W-1:0] cur_hdr;
  npt_entry_t cur_entry;

  logic head_beat;
  logic expire_hit;
  logic checked;
  logic is_late;
  logic is_fwd;
  logic is_mismatch;
  logic is_unexp;
  logic beat_fwd;
  logic good_end;

  assign head_beat = s3_beat.valid && s3_beat.sop;
  assign head_tag = s3_head.tag;
  assign state_tag = head_beat ? s3_head.tag : cur_tag;

  // An expiry applied in this cycle wins over a completion for the same tag.
  assign expire_hit = expire_valid && expire_tag == s3_head.tag;
  assign checked = !s3_head.hdr_err && !s3_head.unsup && !s3_head.tag_high && s3_rid_ok;
  assign is_late = head_beat && checked && (state_quar || (state_live && expire_hit));
  assign is_fwd = head_beat && checked && state_live && !expire_hit &&
      (s3_head.status_err || s3_seq_ok);
  assign is_mismatch = head_beat && checked && state_live && !expire_hit &&
      !s3_head.status_err && !s3_seq_ok;
  assign is_unexp = head_beat && !s3_head.hdr_err && !is_late && !is_fwd && !is_mismatch;

  assign beat_fwd = s3_beat.valid && (s3_beat.sop ? is_fwd : cur_fwd);
  assign good_end = beat_fwd && s3_beat.eop && !s3_beat.bad;

  always_comb begin
    next_entry = cur_entry;
    if (head_beat) begin
      next_entry = s3_entry;
      next_entry.byte_count = s3_head.next_byte_count;
      next_entry.lower_addr = s3_head.next_lower_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_fwd <= 1'b0;
    end else if (head_beat) begin
      cur_fwd <= is_fwd;
    end
  end

  always_ff @(posedge clk) begin
    if (head_beat) begin
      cur_tag <= s3_head.tag;
      cur_release <= s3_head.status_err || s3_head.last;
      cur_status_err <= s3_head.status_err;
      cur_hdr <= s3_beat.data[HDR_W-1:0];
      cur_entry <= next_entry;
    end
  end

  // tag updates at the last beat
  logic end_release;
  logic end_status_err;

  assign end_release = s3_beat.sop ? (s3_head.status_err || s3_head.last) : cur_release;
  assign end_status_err = s3_beat.sop ? s3_head.status_err : cur_status_err;

  assign busy_set = is_fwd && !s3_beat.eop;
  assign busy_clear = beat_fwd && s3_beat.eop && !s3_beat.sop;
  assign release_valid = good_end && end_release;
  assign commit_valid = good_end && !end_release;
  assign commit_progress = '{
          byte_count: next_entry.byte_count,
          lower_addr: next_entry.lower_addr
      };

  // events
  always_comb begin
    event_valid = 1'b1;
    event_type  = ERR_CPL_UNEXPECTED;
    event_hdr   = s3_beat.data[HDR_W-1:0];
    // RX framing has already reported a completion refused at its header
    if (head_beat && s3_head.hdr_err) begin
      event_valid = 1'b0;
    end else if (is_late) begin
      event_type = ERR_CPL_LATE;
    end else if (is_mismatch) begin
      event_type = ERR_CPL_MISMATCH;
    end else if (is_unexp) begin
      event_type = ERR_CPL_UNEXPECTED;
    end else if (good_end && end_status_err) begin
      event_type = ERR_CPL_STATUS;
      if (!s3_beat.sop) event_hdr = cur_hdr;
    end else begin
      event_valid = 1'b0;
    end
  end

  assign drop_valid = head_beat && !is_fwd;
  assign drop_payload_dw = s3_beat.payload_dw;
  assign late_inc = is_late;
  assign unexp_inc = is_unexp;

  // stage 4
  beat_t s4_beat;
  logic [15:0] s4_orig_rid;
  logic [PCIE_TAG_W-1:0] s4_orig_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_beat.valid <= 1'b0;
    end else begin
      s4_beat.valid <= beat_fwd;
    end
  end

  always_ff @(posedge clk) begin
    s4_beat.sop <= s3_beat.sop;
    s4_beat.eop <= s3_beat.eop;
    s4_beat.data <= s3_beat.data;
    s4_beat.dw_count <= s3_beat.dw_count;
    s4_beat.bad <= s3_beat.bad;
    s4_beat.payload_dw <= s3_beat.payload_dw;
    s4_orig_rid <= s3_entry.orig_rid;
    s4_orig_tag <= s3_entry.orig_tag;
  end

  // header rewrite: completer ID, requester ID and tag
  logic [DATA_W-1:0] s4_data;

  always_comb begin
    s4_data = s4_beat.data;
    if (s4_beat.sop) begin
      s4_data[63:48] = cpl_id;
      s4_data[95:80] = s4_orig_rid;
      s4_data[79:72] = s4_orig_tag[7:0];
      s4_data[23] = s4_orig_tag[9];
      s4_data[19] = s4_orig_tag[8];
    end
  end

  // stage 5
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s4_beat.valid;
    end
  end

  always_ff @(posedge clk) begin
    out_sop <= s4_beat.sop;
    out_eop <= s4_beat.eop;
    out_data <= s4_data;
    out_dw_count <= s4_beat.dw_count;
    out_payload_dw <= s4_beat.payload_dw;
    out_bad <= s4_beat.bad;
  end

endmodule
