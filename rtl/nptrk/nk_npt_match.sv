// Completion path of the non-posted tracker, five register stages from the ingress beat to
// the FC write, with one lane per beat half. Stage 1 takes the entry and the progress of a
// split read from their RAMs, stage 2 forwards newer writes into them and compares, and
// stage 3 decides against the tag flags, serialized with expiries there and low half first,
// so the high half sees what the low half left. A forwarded completion advances or releases
// its tag only at a good last beat.
module nk_npt_match
  import nk_pkg::*;
  import nk_npt_pkg::*;
#(
    parameter  int unsigned TAGS  = 256,
    parameter  int unsigned LANES = 1,
    localparam int unsigned IDX_W = $clog2(TAGS)
) (
    input logic clk,
    input logic rst_n,

    // completion halves, lane 0 the low half
    input logic [LANES-1:0] in_valid,
    input logic [LANES-1:0] in_sop,
    input logic [LANES-1:0] in_eop,
    input logic [LANES-1:0][DATA_W-1:0] in_data,
    input logic [LANES-1:0][DW_CNT_W-1:0] in_dw_count,
    input logic [LANES-1:0] in_bad,
    input tlp_kind_e [LANES-1:0] in_kind,
    input logic [LANES-1:0][PCIE_TAG_W-1:0] in_tag,
    input logic [LANES-1:0][15:0] in_req_id,
    input logic [LANES-1:0][2:0] in_status,
    input logic [LANES-1:0] in_has_data,
    input logic [LANES-1:0][11:0] in_byte_count,
    input logic [LANES-1:0][LA_W-1:0] in_lower_addr,
    input logic [LANES-1:0][10:0] in_payload_dw,
    input logic [LANES-1:0] in_hdr_err,
    /* verilator lint_off UNUSEDSIGNAL */
    /* slang lint_off unused-port */
    // RX framing reports a completion refused at its header, so the type is not needed
    input err_type_e [LANES-1:0] in_hdr_err_type,
    /* slang lint_on unused-port */
    /* verilator lint_on UNUSEDSIGNAL */

    // completer ID on the requester's side
    input logic [15:0] cpl_id,

    // entry and progress RAMs, and whether the tag has progress of its own
    output logic [LANES-1:0] rd_en,
    output logic [LANES-1:0][IDX_W-1:0] rd_tag,
    input match_word_t [LANES-1:0] rd_word,
    input progress_t [LANES-1:0] rd_progress,
    output logic [LANES-1:0][IDX_W-1:0] progress_tag,
    input logic [LANES-1:0] progress_flag,

    // allocation, which writes the entry RAM
    input logic alloc_valid,
    input logic [IDX_W-1:0] alloc_tag,
    input npt_entry_t alloc_entry,

    // tag flags
    output logic [LANES-1:0][IDX_W-1:0] head_tag,
    output logic [LANES-1:0][IDX_W-1:0] state_tag,
    input logic [LANES-1:0] state_live,
    input logic [LANES-1:0] state_quar,
    output logic [LANES-1:0] busy_set,
    output logic [LANES-1:0] busy_clear,
    output logic [LANES-1:0] release_valid,
    input logic expire_valid,
    input logic [IDX_W-1:0] expire_tag,

    // progress of a split read
    output logic [LANES-1:0] commit_valid,
    output progress_t [LANES-1:0] commit_progress,

    // forwarded halves
    output logic [LANES-1:0] out_valid,
    output logic [LANES-1:0] out_sop,
    output logic [LANES-1:0] out_eop,
    output logic [LANES-1:0][DATA_W-1:0] out_data,
    output logic [LANES-1:0][DW_CNT_W-1:0] out_dw_count,
    output logic [LANES-1:0][10:0] out_payload_dw,
    output logic [LANES-1:0] out_bad,

    // drops and errors
    output logic [LANES-1:0] event_valid,
    output err_type_e [LANES-1:0] event_type,
    output logic [LANES-1:0][HDR_W-1:0] event_hdr,
    output logic [LANES-1:0] drop_valid,
    output logic [LANES-1:0][10:0] drop_payload_dw,
    output logic [LANES-1:0] late_inc,
    output logic [LANES-1:0] unexp_inc
);

  typedef struct packed {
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

  // stage 0, completion beats only. A TLP that starts in the high half goes on in the low
  // half of the next beat, so its kind and length are carried across lanes.
  logic [LANES-1:0] in_cpl;
  logic cur_cpl;
  logic cur_cpl_next;
  logic [LANES-1:0] beat_cpl;
  logic [LANES-1:0][10:0] lane_payload_dw;

  // stage 1
  logic [LANES-1:0] s1_valid;
  beat_t [LANES-1:0] s1_beat;

  always_comb begin
    logic kind_before;
    logic [10:0] length_before;

    kind_before   = cur_cpl;
    length_before = s1_beat[LANES-1].payload_dw;
    for (int lane = 0; lane < LANES; lane++) begin
      in_cpl[lane] = in_kind[lane] == TK_CPL || in_kind[lane] == TK_CPL_UNSUP;
      if (in_valid[lane] && in_sop[lane]) begin
        kind_before   = in_cpl[lane];
        length_before = in_payload_dw[lane];
      end
      beat_cpl[lane] = in_valid[lane] && kind_before;
      lane_payload_dw[lane] = length_before;
    end
    cur_cpl_next = kind_before;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_cpl <= 1'b0;
    end else begin
      cur_cpl <= cur_cpl_next;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rd_en[lane]  = in_valid[lane] && in_sop[lane] && in_cpl[lane];
      rd_tag[lane] = in_tag[lane][IDX_W-1:0];
    end
  end

  logic [LANES-1:0] s1_unsup;
  logic [LANES-1:0] s1_hdr_err;
  logic [LANES-1:0][PCIE_TAG_W-1:0] s1_tag;
  logic [LANES-1:0][15:0] s1_req_id;
  logic [LANES-1:0][2:0] s1_status;
  logic [LANES-1:0] s1_has_data;
  logic [LANES-1:0][11:0] s1_byte_count;
  logic [LANES-1:0][LA_W-1:0] s1_lower_addr;
  head_t [LANES-1:0] s1_head;
  check_t [LANES-1:0] s1_check;
  npt_entry_t [LANES-1:0] s1_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) s1_valid[lane] <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) s1_valid[lane] <= beat_cpl[lane];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      s1_beat[lane].sop <= in_sop[lane];
      s1_beat[lane].eop <= in_eop[lane];
      s1_beat[lane].data <= in_data[lane];
      s1_beat[lane].dw_count <= in_dw_count[lane];
      s1_beat[lane].bad <= in_bad[lane];
      s1_beat[lane].payload_dw <= lane_payload_dw[lane];
      s1_unsup[lane] <= in_kind[lane] == TK_CPL_UNSUP;
      s1_hdr_err[lane] <= in_hdr_err[lane];
      s1_tag[lane] <= in_tag[lane];
      s1_req_id[lane] <= in_req_id[lane];
      s1_status[lane] <= in_status[lane];
      s1_has_data[lane] <= in_has_data[lane];
      s1_byte_count[lane] <= in_byte_count[lane];
      s1_lower_addr[lane] <= in_lower_addr[lane];
    end
  end

  // Header arithmetic uses the completion's own byte count and lower address. They must
  // equal the entry's for the result to be used, so the entry compare can wait for stage 2.
  always_comb begin
    logic [BC_W-1:0] span;
    logic [  BC_W:0] span_over;

    for (int lane = 0; lane < LANES; lane++) begin
      s1_check[lane].req_id = s1_req_id[lane];
      s1_check[lane].has_data = s1_has_data[lane];
      s1_check[lane].byte_count = (s1_byte_count[lane] == '0) ? BC_W'(4096) :
          BC_W'(s1_byte_count[lane]);
      s1_check[lane].lower_addr = s1_lower_addr[lane];

      span = {s1_beat[lane].payload_dw[10:0], 2'b00} - BC_W'(s1_lower_addr[lane][1:0]);
      span_over = {1'b0, s1_check[lane].byte_count} + (BC_W + 1)'(4);
      s1_check[lane].length_ok = s1_beat[lane].payload_dw != '0 && (BC_W + 1)'(span) < span_over;

      s1_head[lane].unsup = s1_unsup[lane];
      s1_head[lane].hdr_err = s1_hdr_err[lane];
      s1_head[lane].tag = s1_tag[lane][IDX_W-1:0];
      s1_head[lane].tag_high = s1_tag[lane][PCIE_TAG_W-1:IDX_W] != '0;
      s1_head[lane].status_err = s1_status[lane] != CPL_SC;
      s1_head[lane].last = span >= s1_check[lane].byte_count;
      s1_head[lane].next_byte_count = s1_check[lane].byte_count - span;
      s1_head[lane].next_lower_addr = {
        s1_lower_addr[lane][6:2] + s1_beat[lane].payload_dw[4:0], 2'b00
      };
    end
  end

  // The RAMs return unknown data for the address written in the read cycle. The flag is read
  // here, so it already counts the writes of that cycle. Of two commits to one tag in a
  // cycle, the high half's is the newer.
  logic last_alloc_valid;
  logic [IDX_W-1:0] last_alloc_tag;
  npt_entry_t last_alloc_entry;
  logic [LANES-1:0] last_commit_valid;
  logic [LANES-1:0][IDX_W-1:0] last_commit_tag;
  progress_t [LANES-1:0] last_commit_progress;
  npt_entry_t [LANES-1:0] s1_base;
  progress_t [LANES-1:0] s1_progress;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_alloc_valid  <= 1'b0;
      last_commit_valid <= '0;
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

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      progress_tag[lane] = s1_head[lane].tag;
      s1_base[lane] = (last_alloc_valid && last_alloc_tag == s1_head[lane].tag) ?
          last_alloc_entry : from_match_word(rd_word[lane]);
      s1_progress[lane] = rd_progress[lane];
      for (int writer = 0; writer < LANES; writer++) begin
        if (last_commit_valid[writer] && last_commit_tag[writer] == s1_head[lane].tag) begin
          s1_progress[lane] = last_commit_progress[writer];
        end
      end
      s1_entry[lane] = s1_base[lane];
      if (progress_flag[lane]) begin
        s1_entry[lane].byte_count = s1_progress[lane].byte_count;
        s1_entry[lane].lower_addr = s1_progress[lane].lower_addr;
      end
    end
  end

  // stage 2
  logic [LANES-1:0] s2_valid;
  beat_t [LANES-1:0] s2_beat;
  head_t [LANES-1:0] s2_head;
  check_t [LANES-1:0] s2_check;
  npt_entry_t [LANES-1:0] s2_ram_entry;
  npt_entry_t [LANES-1:0] s2_entry;
  logic [LANES-1:0] s2_rid_ok;
  logic [LANES-1:0] s2_seq_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) s2_valid[lane] <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) s2_valid[lane] <= s1_valid[lane];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      s2_beat[lane].sop <= s1_beat[lane].sop;
      s2_beat[lane].eop <= s1_beat[lane].eop;
      s2_beat[lane].data <= s1_beat[lane].data;
      s2_beat[lane].dw_count <= s1_beat[lane].dw_count;
      s2_beat[lane].bad <= s1_beat[lane].bad;
      s2_beat[lane].payload_dw <= s1_beat[lane].payload_dw;
    end
    s2_head <= s1_head;
    s2_check <= s1_check;
    s2_ram_entry <= s1_entry;
  end

  // forwarding, youngest first: this cycle's commits, this cycle's allocation, last cycle's
  // writes

  // the entry of each lane's completion as the match stage leaves it, and the completion in
  // progress after the whole beat
  npt_entry_t [LANES-1:0] next_entry;
  npt_entry_t carry_entry;
  logic [IDX_W-1:0] carry_tag;

  // The commits of this cycle are decided late, so every candidate is compared and the
  // commits select between the results.
  npt_entry_t [LANES-1:0] s2_older_entry;
  logic [LANES-1:0][LANES-1:0] s2_commit_hit;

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
    for (int lane = 0; lane < LANES; lane++) begin
      s2_older_entry[lane] = s2_ram_entry[lane];
      if (last_alloc_valid && last_alloc_tag == s2_head[lane].tag) begin
        s2_older_entry[lane] = last_alloc_entry;
      end
      for (int writer = 0; writer < LANES; writer++) begin
        if (last_commit_valid[writer] && last_commit_tag[writer] == s2_head[lane].tag) begin
          s2_older_entry[lane].byte_count = last_commit_progress[writer].byte_count;
          s2_older_entry[lane].lower_addr = last_commit_progress[writer].lower_addr;
        end
      end
      if (alloc_valid && alloc_tag == s2_head[lane].tag) s2_older_entry[lane] = alloc_entry;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      s2_entry[lane] = s2_older_entry[lane];
      {s2_rid_ok[lane], s2_seq_ok[lane]} = entry_checks(
        s2_older_entry[lane].xlat_rid,
        s2_older_entry[lane].byte_count,
        s2_older_entry[lane].lower_addr,
        s2_check[lane]
      );
      for (int writer = 0; writer < LANES; writer++) begin
        s2_commit_hit[lane][writer] = commit_valid[writer] &&
            state_tag[writer] == s2_head[lane].tag;
        if (s2_commit_hit[lane][writer]) begin
          s2_entry[lane] = next_entry[writer];
          {s2_rid_ok[lane], s2_seq_ok[lane]} = entry_checks(
            next_entry[writer].xlat_rid,
            next_entry[writer].byte_count,
            next_entry[writer].lower_addr,
            s2_check[lane]
          );
        end
      end
    end
  end

  // stage 3
  logic [LANES-1:0] s3_valid;
  beat_t [LANES-1:0] s3_beat;
  head_t [LANES-1:0] s3_head;
  npt_entry_t [LANES-1:0] s3_entry;
  logic [LANES-1:0] s3_rid_ok;
  logic [LANES-1:0] s3_seq_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) s3_valid[lane] <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) s3_valid[lane] <= s2_valid[lane];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      s3_beat[lane].sop <= s2_beat[lane].sop;
      s3_beat[lane].eop <= s2_beat[lane].eop;
      s3_beat[lane].data <= s2_beat[lane].data;
      s3_beat[lane].dw_count <= s2_beat[lane].dw_count;
      s3_beat[lane].bad <= s2_beat[lane].bad;
      s3_beat[lane].payload_dw <= s2_beat[lane].payload_dw;
    end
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

  logic carry_fwd;
  logic carry_release;
  logic carry_status_err;
  logic [HDR_W-1:0] carry_hdr;

  logic [LANES-1:0] head_beat;
  logic [LANES-1:0] expire_hit;
  logic [LANES-1:0] checked;
  logic [LANES-1:0] lane_live;
  logic [LANES-1:0] lane_seq_ok;
  logic [LANES-1:0] is_late;
  logic [LANES-1:0] is_fwd;
  logic [LANES-1:0] is_mismatch;
  logic [LANES-1:0] is_unexp;
  logic [LANES-1:0] beat_fwd;
  logic [LANES-1:0] good_end;
  logic [LANES-1:0] end_release;
  logic [LANES-1:0] end_status_err;
  logic [LANES-1:0][HDR_W-1:0] end_hdr;

  // Two completions of one tag in a beat. The high half is also compared in stage 2 against
  // the low half's advance, and the match stage takes that result if the low half commits
  // it. The low half's completion is either its own header in this beat or the completion in
  // progress after the beat now in the match stage. A release by the low half leaves the tag
  // not live for the high half.
  assign lane_live[0]   = state_live[0];
  assign lane_seq_ok[0] = s3_seq_ok[0];

  for (genvar lane = 1; lane < LANES; lane++) begin : g_after_low
    logic [IDX_W-1:0] low_tag;
    logic [ BC_W-1:0] low_byte_count;
    logic [ LA_W-1:0] low_lower_addr;
    logic s2_same_low;
    logic s2_seq_ok_low;
    logic s3_same_low;
    logic s3_seq_ok_low;

    always_comb begin
      if (s2_beat[lane-1].sop) begin
        low_tag = s2_head[lane-1].tag;
        low_byte_count = s2_head[lane-1].next_byte_count;
        low_lower_addr = s2_head[lane-1].next_lower_addr;
      end else begin
        low_tag = carry_tag;
        low_byte_count = carry_entry.byte_count;
        low_lower_addr = carry_entry.lower_addr;
      end
    end

    assign s2_same_low = low_tag == s2_head[lane].tag;
    assign s2_seq_ok_low = s2_check[lane].has_data && s2_check[lane].length_ok &&
        low_byte_count == s2_check[lane].byte_count && low_lower_addr == s2_check[lane].lower_addr;

    always_ff @(posedge clk) begin
      s3_same_low <= s2_same_low;
      s3_seq_ok_low <= s2_seq_ok_low;
    end

    assign lane_live[lane] = state_live[lane] && !(release_valid[lane-1] && s3_same_low);
    assign lane_seq_ok[lane] = (commit_valid[lane-1] && s3_same_low) ? s3_seq_ok_low :
        s3_seq_ok[lane];
  end

  // The match stage, low half first. A later half of a completion takes the decision of its
  // header, which may stand in a lower half of the same beat.
  always_comb begin
    carry_fwd = cur_fwd;
    carry_tag = cur_tag;
    carry_release = cur_release;
    carry_status_err = cur_status_err;
    carry_hdr = cur_hdr;
    carry_entry = cur_entry;
    for (int lane = 0; lane < LANES; lane++) begin
      head_beat[lane] = s3_valid[lane] && s3_beat[lane].sop;
      head_tag[lane] = s3_head[lane].tag;

      // an expiry applied in this cycle wins over a completion for the same tag, in both halves
      expire_hit[lane] = expire_valid && expire_tag == s3_head[lane].tag;
      checked[lane] = !s3_head[lane].hdr_err && !s3_head[lane].unsup &&
          !s3_head[lane].tag_high && s3_rid_ok[lane];
      is_late[lane] = head_beat[lane] && checked[lane] &&
          (state_quar[lane] || (lane_live[lane] && expire_hit[lane]));
      is_fwd[lane] = head_beat[lane] && checked[lane] && lane_live[lane] && !expire_hit[lane] &&
          (s3_head[lane].status_err || lane_seq_ok[lane]);
      is_mismatch[lane] = head_beat[lane] && checked[lane] && lane_live[lane] &&
          !expire_hit[lane] && !s3_head[lane].status_err && !lane_seq_ok[lane];
      is_unexp[lane] = head_beat[lane] && !s3_head[lane].hdr_err && !is_late[lane] &&
          !is_fwd[lane] && !is_mismatch[lane];

      if (head_beat[lane]) begin
        next_entry[lane] = s3_entry[lane];
        next_entry[lane].byte_count = s3_head[lane].next_byte_count;
        next_entry[lane].lower_addr = s3_head[lane].next_lower_addr;
        beat_fwd[lane] = is_fwd[lane];
        state_tag[lane] = s3_head[lane].tag;
        end_release[lane] = s3_head[lane].status_err || s3_head[lane].last;
        end_status_err[lane] = s3_head[lane].status_err;
        end_hdr[lane] = s3_beat[lane].data[HDR_W-1:0];
      end else begin
        next_entry[lane] = carry_entry;
        beat_fwd[lane] = s3_valid[lane] && carry_fwd;
        state_tag[lane] = carry_tag;
        end_release[lane] = carry_release;
        end_status_err[lane] = carry_status_err;
        end_hdr[lane] = carry_hdr;
      end
      good_end[lane] = beat_fwd[lane] && s3_beat[lane].eop && !s3_beat[lane].bad;

      if (head_beat[lane]) begin
        carry_fwd = is_fwd[lane];
        carry_tag = s3_head[lane].tag;
        carry_release = end_release[lane];
        carry_status_err = end_status_err[lane];
        carry_hdr = end_hdr[lane];
        carry_entry = next_entry[lane];
      end

      // tag updates at the last beat
      busy_set[lane] = is_fwd[lane] && !s3_beat[lane].eop;
      busy_clear[lane] = beat_fwd[lane] && s3_beat[lane].eop && !s3_beat[lane].sop;
      release_valid[lane] = good_end[lane] && end_release[lane];
      commit_valid[lane] = good_end[lane] && !end_release[lane];
      commit_progress[lane] = '{
          byte_count: next_entry[lane].byte_count,
          lower_addr: next_entry[lane].lower_addr
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_fwd <= 1'b0;
    end else begin
      cur_fwd <= carry_fwd;
    end
  end

  always_ff @(posedge clk) begin
    cur_tag <= carry_tag;
    cur_release <= carry_release;
    cur_status_err <= carry_status_err;
    cur_hdr <= carry_hdr;
    cur_entry <= carry_entry;
  end

  // events
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      event_valid[lane] = 1'b1;
      event_type[lane]  = ERR_CPL_UNEXPECTED;
      event_hdr[lane]   = s3_beat[lane].data[HDR_W-1:0];
      // RX framing has already reported a completion refused at its header
      if (head_beat[lane] && s3_head[lane].hdr_err) begin
        event_valid[lane] = 1'b0;
      end else if (is_late[lane]) begin
        event_type[lane] = ERR_CPL_LATE;
      end else if (is_mismatch[lane]) begin
        event_type[lane] = ERR_CPL_MISMATCH;
      end else if (is_unexp[lane]) begin
        event_type[lane] = ERR_CPL_UNEXPECTED;
      end else if (good_end[lane] && end_status_err[lane]) begin
        event_type[lane] = ERR_CPL_STATUS;
        if (!s3_beat[lane].sop) event_hdr[lane] = end_hdr[lane];
      end else begin
        event_valid[lane] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      drop_valid[lane] = head_beat[lane] && !is_fwd[lane];
      drop_payload_dw[lane] = s3_beat[lane].payload_dw;
    end
  end

  assign late_inc  = is_late;
  assign unexp_inc = is_unexp;

  // stage 4
  logic [LANES-1:0] s4_valid;
  beat_t [LANES-1:0] s4_beat;
  logic [LANES-1:0][15:0] s4_orig_rid;
  logic [LANES-1:0][PCIE_TAG_W-1:0] s4_orig_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) s4_valid[lane] <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) s4_valid[lane] <= beat_fwd[lane];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      s4_beat[lane].sop <= s3_beat[lane].sop;
      s4_beat[lane].eop <= s3_beat[lane].eop;
      s4_beat[lane].data <= s3_beat[lane].data;
      s4_beat[lane].dw_count <= s3_beat[lane].dw_count;
      s4_beat[lane].bad <= s3_beat[lane].bad;
      s4_beat[lane].payload_dw <= s3_beat[lane].payload_dw;
      s4_orig_rid[lane] <= s3_entry[lane].orig_rid;
      s4_orig_tag[lane] <= s3_entry[lane].orig_tag;
    end
  end

  // header rewrite
  logic [LANES-1:0][DATA_W-1:0] s4_data;

  // Besides the IDs and the tag, TD is cleared because no digest is forwarded, and dword 3
  // is zeroed because it is padding in every completion header.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      s4_data[lane] = s4_beat[lane].data;
      if (s4_beat[lane].sop) begin
        s4_data[lane][15] = 1'b0;
        s4_data[lane][63:48] = cpl_id;
        s4_data[lane][95:80] = s4_orig_rid[lane];
        s4_data[lane][79:72] = s4_orig_tag[lane][7:0];
        s4_data[lane][23] = s4_orig_tag[lane][9];
        s4_data[lane][19] = s4_orig_tag[lane][8];
        s4_data[lane][127:96] = 32'h0;
      end
    end
  end

  // stage 5
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) out_valid[lane] <= s4_valid[lane];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      out_sop[lane] <= s4_beat[lane].sop;
      out_eop[lane] <= s4_beat[lane].eop;
      out_data[lane] <= s4_data[lane];
      out_dw_count[lane] <= s4_beat[lane].dw_count;
      out_payload_dw[lane] <= s4_beat[lane].payload_dw;
      out_bad[lane] <= s4_beat[lane].bad;
    end
  end

endmodule
