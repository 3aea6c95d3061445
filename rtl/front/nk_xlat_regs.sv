// Translation registers of one side. Software writes a window's shadow set, and a write to its
// CTRL commits the set: the copy read by the first pipeline stage is loaded one cycle later and
// each later stage's copy one cycle after that. While a commit travels, writes to the window
// are kept in a pending copy and move to the shadow once the commit has reached the last stage.
// The other tables are written directly, but each write reaches the table copy k cycles late,
// k being the stage that reads it (S1 for the requester-ID and PASID tables, S4 for the
// segment table), and register reads see the writes still on their way. The register channels
// are applied in channel order within a cycle, as if each came one cycle after the one below.
module nk_xlat_regs
  import nk_pkg::*;
#(
    parameter side_e SIDE = SIDE_H,
    parameter bit SEGMENT_EN = 1'b1,
    parameter bit TRACK_EN = 1'b0,
    parameter int unsigned LANES = 1,
    localparam int unsigned PAGE_W = ADDR_W - PAGE_SHIFT,
    localparam int unsigned CMP_LO_W = 32,
    localparam int unsigned CMP_HI_W = PAGE_W - CMP_LO_W
) (
    input logic clk,
    input logic rst_n,
    nk_csr_if.slave csr,
    // committed window fields, each held for the stage that reads it
    output logic [NUM_WIN-1:0][CMP_LO_W-1:0] s1_base_lo,
    output logic [NUM_WIN-1:0][CMP_LO_W-1:0] s1_limit_lo,
    output logic [NUM_WIN-1:0][CMP_HI_W-1:0] s1_base_hi,
    output logic [NUM_WIN-1:0][CMP_HI_W-1:0] s2_limit_hi,
    output logic [NUM_WIN-1:0] s2_enable,
    output logic [NUM_WIN-1:0] s3_tracked,
    output logic [NUM_WIN-1:0][GUEST_W-1:0] s3_guest,
    output logic s3_seg_en,
    output logic [5:0] s3_seg_shift,
    output logic [NUM_WIN-1:0][PAGE_W-1:0] s4_xlat,
    // tables written directly
    output logic [NUM_SEG-1:0] seg_valid,
    output logic [NUM_SEG-1:0][PAGE_W-1:0] seg_base,
    output logic [NUM_RID-1:0] rid_valid,
    output logic [NUM_RID-1:0][15:0] rid_src,
    output logic [NUM_RID-1:0][15:0] rid_xlat,
    output logic rid_en,
    output logic [NUM_PASID-1:0] pasid_valid,
    output logic [NUM_PASID-1:0][PASID_W-1:0] pasid_src,
    output logic [NUM_PASID-1:0][15:0] pasid_rid,
    output logic [NUM_PASID-1:0][PASID_W-1:0] pasid_xlat,
    output logic [NUM_PASID-1:0][GUEST_W-1:0] pasid_guest,
    output logic pasid_en
);

  // window registers, in address order
  localparam int unsigned NUM_WREG = 7;
  localparam int unsigned WR_BASE_LO = 0;
  localparam int unsigned WR_BASE_HI = 1;
  localparam int unsigned WR_LIMIT_LO = 2;
  localparam int unsigned WR_LIMIT_HI = 3;
  localparam int unsigned WR_XLAT_LO = 4;
  localparam int unsigned WR_XLAT_HI = 5;
  localparam int unsigned WR_CTRL = 6;

  // CTRL fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_TRACKED = 1;
  localparam int unsigned CTRL_SEGMENTED = 2;
  localparam int unsigned CTRL_SHIFT_LSB = 8;
  localparam int unsigned CTRL_GUEST_LSB = 16;

  // guests exist only on the tracked chassis side
  localparam bit GUEST_EN = TRACK_EN && SIDE == SIDE_C;

  localparam int unsigned CHANNELS = NUM_SIDES * LANES;
  localparam int unsigned COMMIT_STAGES = 4;
  localparam int unsigned LO_BITS = 32 - PAGE_SHIFT;
  localparam logic [REG_ADDR_W-1:0] BLOCK_BASE = (SIDE == SIDE_H) ? RB_XLAT_H : RB_XLAT_C;
  localparam int unsigned LOCAL_QW_W = $clog2(RB_XLAT_BYTES / 8);
  localparam logic [31:0] LO_MASK = 32'hFFFF_F000;

  // PASID table block, two quadwords an entry
  localparam logic [REG_ADDR_W-1:0] PASID_BASE = (SIDE == SIDE_H) ? 16'h5000 : 16'h5200;
  localparam int unsigned PASID_QW_W = PASID_IDX_W + 1;
  localparam int unsigned PASID_GUEST_LSB = 24;

  // A TLP whose first beat is on the RX pins in cycle W reaches stage k in cycle W + k + 1, so
  // a table read by stage k takes a write applied in cycle W at the end of cycle W + k.
  localparam int unsigned TABLE_DELAY = 1;
  localparam int unsigned SEG_DELAY = 4;

  // one channel's table write on its way to the tables
  typedef struct packed {
    logic block;
    logic pasid;
    logic [LOCAL_QW_W-1:0] qw;
    logic [7:0] strb;
    logic [63:0] wdata;
  } table_write_t;

  function automatic logic [31:0] wreg_mask(input int unsigned win, input int unsigned reg_idx);
    logic [31:0] mask;
    case (reg_idx)
      WR_BASE_LO, WR_LIMIT_LO, WR_XLAT_LO: mask = LO_MASK;
      WR_CTRL: begin
        mask = '0;
        mask[CTRL_ENABLE] = 1'b1;
        mask[CTRL_TRACKED] = TRACK_EN;
        mask[CTRL_GUEST_LSB+:GUEST_W] = {GUEST_W{GUEST_EN}};
        if (SEGMENT_EN && win == 0) begin
          mask[CTRL_SEGMENTED] = 1'b1;
          mask[CTRL_SHIFT_LSB+:6] = 6'h3F;
        end
      end
      default: mask = '1;
    endcase
    return mask;
  endfunction

  // state
  logic [NUM_WIN-1:0][NUM_WREG-1:0][31:0] shadow;
  logic [NUM_WIN-1:0][NUM_WREG-1:0][31:0] pending;
  logic [NUM_WIN-1:0][NUM_WREG-1:0] dirty;
  logic [NUM_WIN-1:0] pend_commit;
  logic [COMMIT_STAGES:1][NUM_WIN-1:0] token;
  logic [NUM_SEG-1:0][31:0] seg_lo;
  logic [NUM_SEG-1:0][31:0] seg_hi;
  logic [NUM_RID-1:0][31:0] rid_entry;
  logic [NUM_RID-1:0] rid_valid_q;
  logic xctrl_rid_en;
  logic xctrl_pasid_en;
  logic [NUM_PASID-1:0][PASID_W-1:0] pasid_src_q;
  logic [NUM_PASID-1:0][15:0] pasid_rid_q;
  logic [NUM_PASID-1:0][PASID_W-1:0] pasid_xlat_q;
  logic [NUM_PASID-1:0][GUEST_W-1:0] pasid_guest_q;
  logic [NUM_PASID-1:0] pasid_valid_q;
  table_write_t [SEG_DELAY:1][CHANNELS-1:0] table_line;

  logic [NUM_WIN-1:0][NUM_WREG-1:0][31:0] shadow_next;
  logic [NUM_WIN-1:0][NUM_WREG-1:0][31:0] pending_next;
  logic [NUM_WIN-1:0][NUM_WREG-1:0] dirty_next;
  logic [NUM_WIN-1:0] pend_commit_next;
  logic [NUM_WIN-1:0] go;
  logic [NUM_SEG-1:0][31:0] seg_lo_next;
  logic [NUM_SEG-1:0][31:0] seg_hi_next;
  logic [NUM_RID-1:0][31:0] rid_entry_next;
  logic [NUM_RID-1:0] rid_valid_next;
  logic xctrl_rid_en_next;
  logic xctrl_pasid_en_next;
  logic [NUM_PASID-1:0][PASID_W-1:0] pasid_src_next;
  logic [NUM_PASID-1:0][15:0] pasid_rid_next;
  logic [NUM_PASID-1:0][PASID_W-1:0] pasid_xlat_next;
  logic [NUM_PASID-1:0][GUEST_W-1:0] pasid_guest_next;
  logic [NUM_PASID-1:0] pasid_valid_next;
  logic [NUM_WIN-1:0] in_flight;

  always_comb begin
    in_flight = '0;
    for (int k = 1; k <= COMMIT_STAGES; k++) in_flight |= token[k];
  end

  // address decode per channel
  logic [CHANNELS-1:0] block_hit;
  logic [CHANNELS-1:0][LOCAL_QW_W-1:0] local_qw;
  logic [CHANNELS-1:0] pasid_hit;
  logic [CHANNELS-1:0][PASID_QW_W-1:0] pasid_qw;

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      block_hit[ch] = csr.req[ch] &&
          (csr.addr[ch][CSR_QW_ADDR_W-1:LOCAL_QW_W] == BLOCK_BASE[REG_ADDR_W-1:LOCAL_QW_W+3]);
      local_qw[ch] = csr.addr[ch][LOCAL_QW_W-1:0];
      pasid_hit[ch] = csr.req[ch] &&
          (csr.addr[ch][CSR_QW_ADDR_W-1:PASID_QW_W] == PASID_BASE[REG_ADDR_W-1:PASID_QW_W+3]);
      pasid_qw[ch] = csr.addr[ch][PASID_QW_W-1:0];
    end
  end

  // Writes, lowest channel first. Every register's next value is picked from all channels in
  // parallel, so no channel's address decode waits on another's merge. A channel sees the
  // window busy when a lower channel commits it in the same cycle.
  logic [CHANNELS-1:0] block_write;
  logic [CHANNELS-1:0][NUM_WIN-1:0][NUM_WREG-1:0] win_write;
  logic [CHANNELS-1:0][NUM_SEG-1:0] seg_write;
  logic [CHANNELS-1:0][NUM_RID-1:0] rid_write;
  logic [CHANNELS-1:0] xctrl_write;
  logic [CHANNELS-1:0] pasid_valid_write;
  logic [CHANNELS-1:0][NUM_PASID-1:0][1:0] pasid_write;

  table_write_t [CHANNELS-1:0] table_write_in;
  table_write_t [CHANNELS-1:0] table_write;
  table_write_t [CHANNELS-1:0] seg_table_write;

  assign table_write = table_line[TABLE_DELAY];
  assign seg_table_write = table_line[SEG_DELAY];

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      block_write[ch] = block_hit[ch] && csr.write[ch];
      for (int w = 0; w < NUM_WIN; w++) begin
        for (int r = 0; r < NUM_WREG; r++) begin
          win_write[ch][w][r] = block_write[ch] && local_qw[ch][LOCAL_QW_W-1:5] == '0 &&
              local_qw[ch][4:2] == 3'(w) && local_qw[ch][1:0] == 2'(r / 2) &&
              csr.strb[ch][4*(r%2)+:4] != 4'h0;
        end
      end

      table_write_in[ch].block = block_write[ch] && local_qw[ch][LOCAL_QW_W-1:5] != '0;
      table_write_in[ch].pasid = pasid_hit[ch] && csr.write[ch];
      table_write_in[ch].qw = pasid_hit[ch] ? LOCAL_QW_W'(pasid_qw[ch]) : local_qw[ch];
      table_write_in[ch].strb = csr.strb[ch];
      table_write_in[ch].wdata = csr.wdata[ch];

      for (int i = 0; i < NUM_SEG; i++) begin
        seg_write[ch][i] = SEGMENT_EN && seg_table_write[ch].block &&
            seg_table_write[ch].qw == LOCAL_QW_W'(NUM_SEG + i);
      end
      for (int i = 0; i < NUM_RID; i++) begin
        rid_write[ch][i] = table_write[ch].block &&
            table_write[ch].qw == LOCAL_QW_W'(2 * NUM_SEG + i / 2);
      end
      xctrl_write[ch] = table_write[ch].block && table_write[ch].qw == LOCAL_QW_W'(80);
      pasid_valid_write[ch] = table_write[ch].block && table_write[ch].qw == LOCAL_QW_W'(81);
      for (int i = 0; i < NUM_PASID; i++) begin
        for (int q = 0; q < 2; q++) begin
          pasid_write[ch][i][q] = table_write[ch].pasid &&
              table_write[ch].qw == LOCAL_QW_W'(2 * i + q);
        end
      end
    end
  end

  // one PASID entry as software sees it, quadword then dword
  function automatic logic [1:0][1:0][31:0] pasid_entry(
      input logic [PASID_W-1:0] src, input logic [15:0] rid, input logic [PASID_W-1:0] xlat,
      input logic [GUEST_W-1:0] guest);
    logic [1:0][1:0][31:0] entry;
    entry = '0;
    entry[0][0][PASID_W-1:0] = src;
    entry[0][1][15:0] = rid;
    entry[1][0][PASID_W-1:0] = xlat;
    entry[1][0][PASID_GUEST_LSB+:GUEST_W] = guest;
    return entry;
  endfunction

  // per byte, a higher channel's byte wins over a lower one's, which wins over the old one
  function automatic logic [31:0] pick_dw(input logic [31:0] old,
                                          input logic [CHANNELS-1:0][31:0] channel_data,
                                          input logic [CHANNELS-1:0][3:0] channel_strb);
    logic [31:0] result;
    result = old;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int b = 0; b < 4; b++) begin
        if (channel_strb[ch][b]) result[8*b+:8] = channel_data[ch][8*b+:8];
      end
    end
    return result;
  endfunction

  // one dword of every channel's write data
  logic [1:0][CHANNELS-1:0][31:0] csr_dw;
  logic [1:0][CHANNELS-1:0][31:0] table_dw;
  logic [1:0][CHANNELS-1:0][31:0] seg_dw;

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        csr_dw[d][ch]   = csr.wdata[ch][32*d+:32];
        table_dw[d][ch] = table_write[ch].wdata[32*d+:32];
        seg_dw[d][ch]   = seg_table_write[ch].wdata[32*d+:32];
      end
    end
  end

  // window state; busy is the window as each channel finds it
  logic [NUM_WIN-1:0] move;
  logic [CHANNELS-1:0][NUM_WIN-1:0] busy;
  logic [CHANNELS-1:0][NUM_WIN-1:0] commit;

  always_comb begin
    for (int w = 0; w < NUM_WIN; w++) begin
      logic seen;
      logic held;
      move[w] = !in_flight[w] && (dirty[w] != '0 || pend_commit[w]);
      seen = in_flight[w] || pend_commit[w];
      held = 1'b0;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        busy[ch][w]   = seen;
        commit[ch][w] = win_write[ch][w][WR_CTRL] && !seen;
        held |= win_write[ch][w][WR_CTRL] && seen;
        seen |= win_write[ch][w][WR_CTRL];
      end
      go[w] = !in_flight[w] && pend_commit[w];
      for (int ch = 0; ch < CHANNELS; ch++) go[w] |= commit[ch][w];
      pend_commit_next[w] = (pend_commit[w] && !move[w]) || held;
    end
  end

  // window registers
  always_comb begin
    for (int w = 0; w < NUM_WIN; w++) begin
      for (int r = 0; r < NUM_WREG; r++) begin
        logic [31:0] mask;
        logic [31:0] moved;
        logic [31:0] base;
        logic [CHANNELS-1:0][3:0] shadow_strb;
        logic [CHANNELS-1:0][3:0] write_strb;
        logic to_shadow;
        logic to_pending;

        to_shadow  = 1'b0;
        to_pending = 1'b0;
        for (int ch = 0; ch < CHANNELS; ch++) begin
          write_strb[ch]  = {4{win_write[ch][w][r]}} & csr.strb[ch][4*(r%2)+:4];
          shadow_strb[ch] = busy[ch][w] ? 4'h0 : write_strb[ch];
          to_shadow |= win_write[ch][w][r] && !busy[ch][w];
          to_pending |= win_write[ch][w][r] && busy[ch][w];
        end

        mask = wreg_mask(w, r);
        moved = (move[w] && dirty[w][r]) ? pending[w][r] : shadow[w][r];
        shadow_next[w][r] = moved;
        if (to_shadow) begin
          shadow_next[w][r] = mask & pick_dw(moved, csr_dw[r%2], shadow_strb);
        end

        // A held write lands on the pending copy if it is dirty and on the shadow otherwise,
        // with the bytes that lower channels wrote to the shadow in this cycle below it.
        base = dirty[w][r] ? pending[w][r] : shadow[w][r];
        pending_next[w][r] = pending[w][r];
        if (to_pending) begin
          pending_next[w][r] = mask & pick_dw(base, csr_dw[r%2], write_strb);
        end

        dirty_next[w][r] = (dirty[w][r] && !move[w]) || to_pending;
      end
    end
  end

  // the byte strobes of one dword of every channel's delayed table write, where it hits
  function automatic logic [CHANNELS-1:0][3:0] line_strb(input table_write_t [CHANNELS-1:0] line,
                                                         input logic [CHANNELS-1:0] hit,
                                                         input int unsigned dw);
    logic [CHANNELS-1:0][3:0] strb;
    for (int ch = 0; ch < CHANNELS; ch++) strb[ch] = {4{hit[ch]}} & line[ch].strb[4*dw+:4];
    return strb;
  endfunction

  // segment and requester-ID tables
  always_comb begin
    for (int i = 0; i < NUM_SEG; i++) begin
      logic [CHANNELS-1:0] hit;
      for (int ch = 0; ch < CHANNELS; ch++) hit[ch] = seg_write[ch][i];
      seg_lo_next[i] = seg_lo[i];
      seg_hi_next[i] = seg_hi[i];
      if (hit != '0) begin
        seg_lo_next[i] = (LO_MASK | 32'h1) &
            pick_dw(seg_lo[i], seg_dw[0], line_strb(seg_table_write, hit, 0));
        seg_hi_next[i] = pick_dw(seg_hi[i], seg_dw[1], line_strb(seg_table_write, hit, 1));
      end
    end

    for (int i = 0; i < NUM_RID; i++) begin
      logic [CHANNELS-1:0] hit;
      for (int ch = 0; ch < CHANNELS; ch++) hit[ch] = rid_write[ch][i];
      rid_entry_next[i] = pick_dw(rid_entry[i], table_dw[i%2], line_strb(table_write, hit, i % 2));
    end

    rid_valid_next = pick_dw(rid_valid_q, table_dw[0], line_strb(table_write, xctrl_write, 0));
    xctrl_rid_en_next = xctrl_rid_en;
    xctrl_pasid_en_next = xctrl_pasid_en;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (xctrl_write[ch] && table_write[ch].strb[4]) begin
        xctrl_rid_en_next   = table_write[ch].wdata[32];
        xctrl_pasid_en_next = table_write[ch].wdata[33];
      end
    end
  end

  // PASID table; the first quadword holds the source PASID and requester ID, the second the
  // translated PASID and guest
  always_comb begin
    for (int i = 0; i < NUM_PASID; i++) begin
      logic [1:0][1:0][31:0] old;
      logic [1:0][1:0][31:0] merged;
      old = pasid_entry(pasid_src_q[i], pasid_rid_q[i], pasid_xlat_q[i], pasid_guest_q[i]);
      for (int q = 0; q < 2; q++) begin
        logic [CHANNELS-1:0] hit;
        for (int ch = 0; ch < CHANNELS; ch++) hit[ch] = pasid_write[ch][i][q];
        for (int d = 0; d < 2; d++) begin
          merged[q][d] = pick_dw(old[q][d], table_dw[d], line_strb(table_write, hit, d));
        end
      end
      pasid_src_next[i]   = merged[0][0][PASID_W-1:0];
      pasid_rid_next[i]   = merged[0][1][15:0];
      pasid_xlat_next[i]  = merged[1][0][PASID_W-1:0];
      pasid_guest_next[i] = GUEST_EN ? merged[1][0][PASID_GUEST_LSB+:GUEST_W] : '0;
    end
    pasid_valid_next =
        pick_dw(pasid_valid_q, table_dw[0], line_strb(table_write, pasid_valid_write, 0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
      pending <= '0;
      dirty <= '0;
      pend_commit <= '0;
      token <= '0;
      seg_lo <= '0;
      seg_hi <= '0;
      rid_entry <= '0;
      rid_valid_q <= '0;
      xctrl_rid_en <= 1'b0;
      xctrl_pasid_en <= 1'b0;
      pasid_src_q <= '0;
      pasid_rid_q <= '0;
      pasid_xlat_q <= '0;
      pasid_guest_q <= '0;
      pasid_valid_q <= '0;
      table_line <= '0;
    end else begin
      shadow <= shadow_next;
      pending <= pending_next;
      dirty <= dirty_next;
      pend_commit <= pend_commit_next;
      token[1] <= go;
      for (int k = 2; k <= COMMIT_STAGES; k++) token[k] <= token[k-1];
      seg_lo <= seg_lo_next;
      seg_hi <= seg_hi_next;
      rid_entry <= rid_entry_next;
      rid_valid_q <= rid_valid_next;
      xctrl_rid_en <= xctrl_rid_en_next;
      xctrl_pasid_en <= xctrl_pasid_en_next;
      pasid_src_q <= pasid_src_next;
      pasid_rid_q <= pasid_rid_next;
      pasid_xlat_q <= pasid_xlat_next;
      pasid_guest_q <= pasid_guest_next;
      pasid_valid_q <= pasid_valid_next;
      table_line <= {table_line[SEG_DELAY-1:1], table_write_in};
    end
  end

  // stage copies, loaded as the commit passes each stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_base_lo <= '0;
      s1_limit_lo <= '0;
      s1_base_hi <= '0;
      s2_limit_hi <= '0;
      s2_enable <= '0;
      s3_tracked <= '0;
      s3_guest <= '0;
      s3_seg_en <= 1'b0;
      s3_seg_shift <= '0;
      s4_xlat <= '0;
    end else begin
      for (int w = 0; w < NUM_WIN; w++) begin
        if (token[1][w]) begin
          s1_base_lo[w] <= {
            shadow[w][WR_BASE_HI][CMP_LO_W-LO_BITS-1:0], shadow[w][WR_BASE_LO][31:PAGE_SHIFT]
          };
          s1_limit_lo[w] <= {
            shadow[w][WR_LIMIT_HI][CMP_LO_W-LO_BITS-1:0], shadow[w][WR_LIMIT_LO][31:PAGE_SHIFT]
          };
          s1_base_hi[w] <= shadow[w][WR_BASE_HI][31:CMP_LO_W-LO_BITS];
        end
        if (token[2][w]) begin
          s2_limit_hi[w] <= shadow[w][WR_LIMIT_HI][31:CMP_LO_W-LO_BITS];
          s2_enable[w]   <= shadow[w][WR_CTRL][CTRL_ENABLE];
        end
        if (token[3][w]) begin
          s3_tracked[w] <= shadow[w][WR_CTRL][CTRL_TRACKED];
          s3_guest[w]   <= shadow[w][WR_CTRL][CTRL_GUEST_LSB+:GUEST_W];
        end
        if (token[4][w]) begin
          s4_xlat[w] <= {shadow[w][WR_XLAT_HI], shadow[w][WR_XLAT_LO][31:PAGE_SHIFT]};
        end
      end
      if (token[3][0]) begin
        s3_seg_en <= shadow[0][WR_CTRL][CTRL_SEGMENTED];
        s3_seg_shift <= shadow[0][WR_CTRL][CTRL_SHIFT_LSB+:6];
      end
    end
  end

  // A segment entry as software sees it: the table with the writes still in the line laid over
  // it, oldest first. The requester-ID and PASID tables are read from their next value, which
  // already holds the one write in their line.
  function automatic logic [63:0] seg_entry(input logic [SEG_IDX_W-1:0] index);
    logic [63:0] value;
    value = {seg_hi[index], seg_lo[index]};
    for (int k = SEG_DELAY; k >= 1; k--) begin
      logic [CHANNELS-1:0] hit;
      logic [1:0][CHANNELS-1:0][31:0] data;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        hit[ch] = table_line[k][ch].block &&
            table_line[k][ch].qw == LOCAL_QW_W'(NUM_SEG + int'(index));
        for (int d = 0; d < 2; d++) data[d][ch] = table_line[k][ch].wdata[32*d+:32];
      end
      for (int d = 0; d < 2; d++) begin
        value[32*d+:32] = pick_dw(value[32*d+:32], data[d], line_strb(table_line[k], hit, d));
      end
    end
    return value & {32'hFFFF_FFFF, LO_MASK | 32'h1};
  endfunction

  // read data, from the state before this cycle's writes
  function automatic logic [63:0] read_qw(input logic [LOCAL_QW_W-1:0] qw);
    logic [63:0] value;
    int unsigned win;
    int unsigned pair;
    value = '0;
    if (qw < LOCAL_QW_W'(32)) begin
      win  = int'(qw[4:2]);
      pair = int'(qw[1:0]);
      case (pair)
        0: value = {shadow[win][WR_BASE_HI], shadow[win][WR_BASE_LO]};
        1: value = {shadow[win][WR_LIMIT_HI], shadow[win][WR_LIMIT_LO] | 32'h0000_0FFF};
        2: value = {shadow[win][WR_XLAT_HI], shadow[win][WR_XLAT_LO]};
        default: value = {31'h0, in_flight[win] || pend_commit[win], shadow[win][WR_CTRL]};
      endcase
    end else if (qw < LOCAL_QW_W'(64)) begin
      if (SEGMENT_EN) value = seg_entry(qw[4:0]);
    end else if (qw < LOCAL_QW_W'(80)) begin
      value = {rid_entry_next[{qw[3:0], 1'b1}], rid_entry_next[{qw[3:0], 1'b0}]};
    end else if (qw == LOCAL_QW_W'(80)) begin
      value = {30'h0, xctrl_pasid_en_next, xctrl_rid_en_next, rid_valid_next};
    end else if (qw == LOCAL_QW_W'(81)) begin
      value = {32'h0, pasid_valid_next};
    end
    return value;
  endfunction

  function automatic logic [63:0] read_pasid_qw(input logic [PASID_QW_W-1:0] qw);
    logic [1:0][1:0][31:0] entry;
    logic [PASID_IDX_W-1:0] index;
    index = qw[PASID_QW_W-1:1];
    entry = pasid_entry(
        pasid_src_next[index],
        pasid_rid_next[index],
        pasid_xlat_next[index],
        pasid_guest_next[index]
    );
    return entry[qw[0]];
  endfunction

  // read data of each channel from the state before this cycle's writes
  logic [CHANNELS-1:0][63:0] read_value;

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      read_value[ch] = '0;
      if (block_hit[ch]) read_value[ch] = read_qw(local_qw[ch]);
      else if (pasid_hit[ch]) read_value[ch] = read_pasid_qw(pasid_qw[ch]);
    end
  end

  if (LANES == 1) begin : g_read
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        csr.rdata <= '0;
      end else begin
        for (int ch = 0; ch < CHANNELS; ch++) begin
          csr.rdata[ch] <= csr.write[ch] ? '0 : read_value[ch];
        end
      end
    end
  end else begin : g_read_forward
    // In the x16 build a read also sees the writes of lower channels in the same cycle, as it
    // would one cycle later, so a window write that a lower channel had held does not show and
    // a lower channel's commit shows as busy. We register the bytes of those writes beside the
    // register read and merge them after the registers, which keeps the forwarding off the
    // read multiplexer's path. The merged value is the same in every cycle.
    logic [CHANNELS-1:0][63:0] written;
    logic [CHANNELS-1:0][7:0] replaced;
    logic [CHANNELS-1:0][63:0] stored_q;
    logic [CHANNELS-1:0][63:0] written_q;
    logic [CHANNELS-1:0][7:0] replaced_q;
    logic [CHANNELS-1:0] write_q;

    // the bits of a quadword that read back as written, and the bits that read as 1
    function automatic logic [1:0][63:0] read_mask(input logic pasid,
                                                   input logic [LOCAL_QW_W-1:0] qw);
      logic [63:0] keep;
      logic [63:0] ones;
      int unsigned win;
      keep = '0;
      ones = '0;
      win  = int'(qw[4:2]);
      if (pasid) begin
        keep = qw[0] ? {32'h0, 5'h0, {GUEST_W{GUEST_EN}}, 4'h0, {PASID_W{1'b1}}} :
            64'h0000_FFFF_000F_FFFF;
      end else if (qw < LOCAL_QW_W'(32)) begin
        case (qw[1:0])
          2'd0: keep = {wreg_mask(win, WR_BASE_HI), wreg_mask(win, WR_BASE_LO)};
          2'd1: begin
            keep = {wreg_mask(win, WR_LIMIT_HI), wreg_mask(win, WR_LIMIT_LO)};
            ones = 64'h0000_0FFF;
          end
          2'd2: keep = {wreg_mask(win, WR_XLAT_HI), wreg_mask(win, WR_XLAT_LO)};
          default: keep = {32'h0, wreg_mask(win, WR_CTRL)};
        endcase
      end else if (qw < LOCAL_QW_W'(64)) begin
        keep = SEGMENT_EN ? {32'hFFFF_FFFF, LO_MASK | 32'h1} : '0;
      end else if (qw < LOCAL_QW_W'(80)) begin
        keep = '1;
      end else if (qw == LOCAL_QW_W'(80)) begin
        keep = {30'h0, 2'b11, 32'hFFFF_FFFF};
      end else if (qw == LOCAL_QW_W'(81)) begin
        keep = {32'h0, 32'hFFFF_FFFF};
      end
      return {ones, keep};
    endfunction

    // A commit of the window by a lower channel sets the busy bit of a CTRL read, which the
    // stored value already holds for a commit from an earlier cycle. The other bits of that
    // byte read as 0 either way, so it is forwarded as the byte 8'h01.
    always_comb begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        logic [1:0][63:0] mask;
        logic window_qw;
        logic lower_commit;
        window_qw = block_hit[ch] && local_qw[ch] < LOCAL_QW_W'(32);
        mask = read_mask(pasid_hit[ch], pasid_hit[ch] ? LOCAL_QW_W'(pasid_qw[ch]) : local_qw[ch]);
        written[ch] = '0;
        replaced[ch] = '0;
        lower_commit = 1'b0;
        for (int low = 0; low < ch; low++) begin
          if (csr.write[low] &&
              ((block_hit[ch] && block_hit[low] && local_qw[low] == local_qw[ch] &&
                !(window_qw && busy[low][local_qw[ch][4:2]])) ||
               (pasid_hit[ch] && pasid_hit[low] && pasid_qw[low] == pasid_qw[ch]))) begin
            for (int b = 0; b < 8; b++) begin
              if (csr.strb[low][b]) begin
                written[ch][8*b+:8] = csr.wdata[low][8*b+:8];
                replaced[ch][b] = 1'b1;
              end
            end
          end
          lower_commit |= win_write[low][local_qw[ch][4:2]][WR_CTRL];
        end
        written[ch] = (written[ch] & mask[0]) | mask[1];
        if (window_qw && local_qw[ch][1:0] == 2'd3) begin
          written[ch][39:32] = 8'h01;
          replaced[ch][4] = lower_commit;
        end
      end
    end

    // The read data are not reset, because the register block reads them only in the cycle
    // after a read and its read route is reset. A reset would bring the rst_n pin into the
    // read multiplexer, where synthesis merges it deep and layout adds hold buffers in front.
    always_ff @(posedge clk) begin
      stored_q  <= read_value;
      written_q <= written;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        replaced_q <= '0;
        write_q <= '0;
      end else begin
        replaced_q <= replaced;
        write_q <= csr.write;
      end
    end

    always_comb begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        for (int b = 0; b < 8; b++) begin
          csr.rdata[ch][8*b+:8] = replaced_q[ch][b] ? written_q[ch][8*b+:8] : stored_q[ch][8*b+:8];
        end
        if (write_q[ch]) csr.rdata[ch] = '0;
      end
    end
  end

  // table outputs
  always_comb begin
    for (int i = 0; i < NUM_SEG; i++) begin
      seg_valid[i] = seg_lo[i][0];
      seg_base[i]  = {seg_hi[i], seg_lo[i][31:PAGE_SHIFT]};
    end
    for (int i = 0; i < NUM_RID; i++) begin
      rid_src[i]  = rid_entry[i][15:0];
      rid_xlat[i] = rid_entry[i][31:16];
    end
  end

  assign rid_valid = rid_valid_q;
  assign rid_en = xctrl_rid_en;
  assign pasid_valid = pasid_valid_q;
  assign pasid_src = pasid_src_q;
  assign pasid_rid = pasid_rid_q;
  assign pasid_xlat = pasid_xlat_q;
  assign pasid_guest = pasid_guest_q;
  assign pasid_en = xctrl_pasid_en;

endmodule
