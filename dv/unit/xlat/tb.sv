// Directed and random unit tests of window translation and routing (chassis side)
`timescale 1ns / 1ps

module tb
  import nk_pkg::*;
#(
    parameter bit SEGMENT_EN = 1'b1,
    parameter bit X16_EN = 1'b0
);

  localparam int unsigned LANES = X16_EN ? 2 : 1;

  localparam bit TRACK_EN = 1'b1;
  localparam logic [15:0] BLOCK = RB_XLAT_C;
  localparam int LATENCY = 5;
  localparam logic [15:0] PEER_BDF = 16'hB1D0;
  localparam logic [63:0] REG_BAR = 64'h0000_00F0_1234_0000;
  localparam int WATCHDOG_CYCLES = 200000;

  typedef enum {
    RT_NONE,
    RT_FP,
    RT_NP,
    RT_REG_WR,
    RT_REG_RD,
    RT_LOCAL,
    RT_DROP,
    RT_MSG
  } route_e;

  typedef struct {
    logic [63:0] base;
    logic [63:0] limit;
    logic [63:0] xlat;
    bit en;
    bit tracked;
    bit seg;
    int shift;
    logic [GUEST_W-1:0] guest;
  } win_t;

  typedef struct {
    int   from_cycle;
    win_t win[NUM_WIN];
  } commit_t;

  typedef struct {
    logic [7:0] ft;
    logic [63:0] addr;
    logic [9:0] length;
    logic [15:0] req_id;
    logic [7:0] tag;
    logic [3:0] first_be;
    logic [3:0] last_be;
    logic [1:0] hint;
    bit ep;
    bit td;
    bit hdr_err;
    err_type_e hdr_err_type;
    bit bad;
    bit parity;
    logic [MAX_GUESTS-1:0] parity_vec;
    logic [MAX_GUESTS-1:0] track_vec;
    bit pfx_valid;
    logic [PFX_W-1:0] pfx;
  } tlp_t;

  typedef struct {
    logic valid;
    logic sop;
    logic eop;
    logic [DATA_W-1:0] data;
    logic [DW_CNT_W-1:0] dw_count;
    logic bad;
    logic tracked;
    logic [10:0] payload_dw;
    pfx_t pfx;
  } fp_beat_t;

  typedef struct {
    route_e route;
    logic [HDR_W-1:0] new_hdr;
    logic [HDR_W-1:0] raw_hdr;
    tlp_hdr_t hdr;
    logic [2:0] status;
    bit err;
    err_type_e etype;
    bit posted;
    bit track;
    logic [KEY_W-1:0] key;
    logic [PAGE_IDX_W-1:0] page;
    logic [15:0] orig_id;
    logic [63:0] reg_wdata;
    logic [7:0] reg_strb;
    pfx_t pfx;
    bit raw_pfx_valid;
    logic [PFX_W-1:0] raw_pfx;
    logic [GUEST_W-1:0] guest;
    bit parity;
    // which tables the lookup found an entry in
    bit seg_used;
    bit rid_found;
    bit pasid_found;
  } expect_t;

  // segment, requester-ID and PASID tables as the translation input sees them from a cycle on
  typedef struct {
    int from_cycle;
    bit seg_valid[NUM_SEG];
    logic [63:0] seg_base[NUM_SEG];
    bit rid_en;
    bit rid_valid[NUM_RID];
    logic [15:0] rid_src[NUM_RID];
    logic [15:0] rid_xlat[NUM_RID];
    bit en;
    bit valid[NUM_PASID];
    logic [PASID_W-1:0] src[NUM_PASID];
    logic [15:0] rid[NUM_PASID];
    logic [PASID_W-1:0] xlat[NUM_PASID];
    logic [GUEST_W-1:0] guest[NUM_PASID];
  } tables_t;

  // stimulus tables
  localparam logic [15:0] PASID_BLOCK = 16'h5200;
  logic [15:0] csr_unmapped[] = '{
      BLOCK + 16'h290, BLOCK + 16'h3F8, BLOCK - 16'h8, 16'h0C00, 16'h5000, 16'h51F8, 16'h5400
  };
  int edge_offsets[] = '{0, 4, 4092, 4096, -4, -4096};
  logic [7:0] np_unsup_types[] = '{
      8'h01,
      8'h21,
      8'h02,
      8'h42,
      8'h04,
      8'h44,
      8'h05,
      8'h45,
      8'h4C,
      8'h6C,
      8'h4D,
      8'h6D,
      8'h4E,
      8'h6E
  };
  logic [7:0] other_types[] = '{8'h30, 8'h34, 8'h72, 8'h0A, 8'h4A, 8'h0B, 8'h4B, 8'h1F, 8'h9A};
  err_type_e hdr_errors[] = '{ERR_MALFORMED, ERR_POISONED_P, ERR_OVERSIZE, ERR_CONTAINED_DROP};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int errors = 0;
  int checks = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  // DUT
  nk_ing_if #(.LANES(LANES)) ing ();
  nk_csr_if #(.LANES(LANES)) csr ();
  nk_qwr_if #(.LANES(LANES)) fp ();
  nk_npwr_if #(.LANES(LANES)) np ();
  nk_reg_if #(.LANES(LANES)) regs ();
  nk_lreq_if #(.LANES(LANES)) lreq ();
  nk_desc_if #(.LANES(LANES)) desc ();
  cfg_side_t cfg_own;
  cfg_side_t cfg_peer;
  logic peer_contained;
  cr_rel_t cr_rel;
  err_event_t [LANES-1:0] err;
  cnt_event_t [LANES-1:0] cnt;

  assign fp.ready = 1'b1;
  assign regs.rdata = '0;

  nk_xlat #(
      .SIDE(SIDE_C),
      .SEGMENT_EN(SEGMENT_EN),
      .TRACK_EN(TRACK_EN),
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ing(ing),
      .cfg_own(cfg_own),
      .cfg_peer(cfg_peer),
      .peer_contained(peer_contained),
      .csr(csr),
      .fp(fp),
      .np(np),
      .regs(regs),
      .lreq(lreq),
      .desc(desc),
      .cr_rel(cr_rel),
      .err(err),
      .cnt(cnt)
  );

  // reporting
  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // model state
  localparam int COMMIT_STAGES = 4;
  commit_t history[$];
  win_t shadow_model[NUM_WIN];
  tables_t table_hist[$];
  int last_commit[NUM_WIN];

  function automatic win_t reset_window();
    return '{base: 0, limit: 64'hFFF, xlat: 0, en: 0, tracked: 0, seg: 0, shift: 0, guest: 0};
  endfunction

  function automatic tables_t reset_tables();
    tables_t zero;
    zero.from_cycle = 0;
    for (int i = 0; i < NUM_SEG; i++) begin
      zero.seg_valid[i] = 0;
      zero.seg_base[i]  = '0;
    end
    zero.rid_en = 0;
    for (int i = 0; i < NUM_RID; i++) begin
      zero.rid_valid[i] = 0;
      zero.rid_src[i]   = '0;
      zero.rid_xlat[i]  = '0;
    end
    zero.en = 0;
    for (int i = 0; i < NUM_PASID; i++) begin
      zero.valid[i] = 0;
      zero.src[i] = '0;
      zero.rid[i] = '0;
      zero.xlat[i] = '0;
      zero.guest[i] = '0;
    end
    return zero;
  endfunction

  // The global reset clears every window and table. No TLP may be in flight when it is
  // asserted, because the model drops the configuration that such a TLP would still use.
  function automatic void model_reset();
    history.delete();
    table_hist.delete();
    table_hist.push_back(reset_tables());
    foreach (shadow_model[w]) begin
      shadow_model[w] = reset_window();
      last_commit[w]  = -COMMIT_STAGES - 1;
    end
  endfunction

  function automatic win_t windows_at(int ing_cycle, int w);
    win_t result;
    result = reset_window();
    foreach (history[i]) begin
      if (history[i].from_cycle <= ing_cycle) result = history[i].win[w];
    end
    return result;
  endfunction

  // CSR access, one cycle per call
  task automatic csr_idle();
    csr.req   = '0;
    csr.write = '0;
    csr.addr  = '0;
    csr.strb  = '0;
    csr.wdata = '0;
  endtask

  task automatic csr_write(int ch, logic [15:0] byte_addr, logic [63:0] wdata, logic [7:0] strb,
                           output int at_cycle);
    @(negedge clk);
    at_cycle = cycle;
    csr_idle();
    csr.req[ch*LANES]   = 1'b1;
    csr.write[ch*LANES] = 1'b1;
    csr.addr[ch*LANES]  = byte_addr[15:3];
    csr.strb[ch*LANES]  = strb;
    csr.wdata[ch*LANES] = wdata;
    @(negedge clk);
    csr_idle();
  endtask

  task automatic csr_read(int ch, logic [15:0] byte_addr, output logic [63:0] rdata);
    @(negedge clk);
    csr_idle();
    csr.req[ch*LANES]  = 1'b1;
    csr.addr[ch*LANES] = byte_addr[15:3];
    @(negedge clk);
    csr_idle();
    rdata = csr.rdata[ch*LANES];
  endtask

  function automatic logic [31:0] ctrl_word(bit en, bit tracked, bit seg, int shift,
                                            logic [GUEST_W-1:0] guest = '0);
    return {13'h0, guest, 2'h0, 6'(shift), 5'h0, seg, tracked, en};
  endfunction

  // program the shadow set of one window and commit it
  task automatic program_window(int w, win_t value, int ch = 0);
    int at;
    csr_write(ch, BLOCK + 16'(32 * w), value.base, 8'hFF, at);
    csr_write(ch, BLOCK + 16'(32 * w + 8), value.limit, 8'hFF, at);
    csr_write(ch, BLOCK + 16'(32 * w + 16), value.xlat, 8'hFF, at);
    csr_write(ch, BLOCK + 16'(32 * w + 24), {
              32'h0, ctrl_word(value.en, value.tracked, value.seg, value.shift, value.guest)},
              8'h0F, at);
    value.base[11:0] = '0;
    value.xlat[11:0] = '0;
    value.limit[11:0] = 12'hFFF;
    value.seg = value.seg && SEGMENT_EN && w == 0;
    value.tracked = value.tracked && TRACK_EN;
    if (!TRACK_EN) value.guest = '0;
    shadow_model[w] = value;
    model_commit(w, at);
    repeat (6) @(negedge clk);
  endtask

  // A CTRL write applied in cycle W commits the shadow set. The first stage reads the new set
  // from W + 2, and WSTATUS reads 1 from W + 1 while the set passes the four stage copies.
  function automatic void model_commit(int w, int at);
    commit_t next;
    next.from_cycle = at + 2;
    for (int i = 0; i < NUM_WIN; i++)
      next.win[i] = (history.size() > 0) ? history[$].win[i] : reset_window();
    next.win[w] = shadow_model[w];
    history.push_back(next);
    last_commit[w] = at;
  endfunction

  function automatic bit commit_busy(int w, int at);
    return at > last_commit[w] && at <= last_commit[w] + COMMIT_STAGES;
  endfunction

  // Table writes. A write applied in cycle W governs the TLPs whose first beat is on the RX
  // pins in cycle W or later, and those reach the translation input in W + 2.
  function automatic tables_t tables_now();
    return table_hist[$];
  endfunction

  function automatic tables_t tables_at(int ing_cycle);
    tables_t result;
    result = table_hist[0];
    foreach (table_hist[i]) if (table_hist[i].from_cycle <= ing_cycle) result = table_hist[i];
    return result;
  endfunction

  // a table register as software reads it, zero for other offsets
  function automatic logic [63:0] table_image(tables_t t, logic [15:0] byte_addr);
    logic [63:0] value;
    int i;
    value = '0;
    if (byte_addr >= BLOCK + 16'h100 && byte_addr < BLOCK + 16'h200) begin
      i = (byte_addr - BLOCK - 16'h100) / 8;
      if (SEGMENT_EN) value = {t.seg_base[i][63:12], 11'h0, t.seg_valid[i]};
    end else if (byte_addr >= BLOCK + 16'h200 && byte_addr < BLOCK + 16'h280) begin
      i = (byte_addr - BLOCK - 16'h200) / 8 * 2;
      value = {t.rid_xlat[i+1], t.rid_src[i+1], t.rid_xlat[i], t.rid_src[i]};
    end else if (byte_addr[15:3] == 13'((BLOCK + 16'h280) >> 3)) begin
      value[33:32] = {t.en, t.rid_en};
      for (int k = 0; k < NUM_RID; k++) value[k] = t.rid_valid[k];
    end else if (byte_addr[15:3] == 13'((BLOCK + 16'h288) >> 3)) begin
      for (int k = 0; k < NUM_PASID; k++) value[k] = t.valid[k];
    end else if (byte_addr >= PASID_BLOCK && byte_addr < PASID_BLOCK + 16'(16 * NUM_PASID)) begin
      i = (byte_addr - PASID_BLOCK) / 16;
      if (byte_addr[3]) value = {32'h0, 5'h0, t.guest[i], 4'h0, t.xlat[i]};
      else value = {16'h0, t.rid[i], 12'h0, t.src[i]};
    end
    return value;
  endfunction

  // the tables after a write of the register at byte_addr, byte by byte
  function automatic tables_t table_merge(tables_t t, logic [15:0] byte_addr, logic [63:0] wdata,
                                          logic [7:0] strb);
    logic [63:0] value;
    int i;
    value = table_image(t, byte_addr);
    for (int b = 0; b < 8; b++) if (strb[b]) value[8*b+:8] = wdata[8*b+:8];
    if (byte_addr >= BLOCK + 16'h100 && byte_addr < BLOCK + 16'h200) begin
      i = (byte_addr - BLOCK - 16'h100) / 8;
      if (SEGMENT_EN) begin
        t.seg_base[i]  = {value[63:12], 12'h0};
        t.seg_valid[i] = value[0];
      end
    end else if (byte_addr >= BLOCK + 16'h200 && byte_addr < BLOCK + 16'h280) begin
      i = (byte_addr - BLOCK - 16'h200) / 8 * 2;
      {t.rid_xlat[i+1], t.rid_src[i+1], t.rid_xlat[i], t.rid_src[i]} = value;
    end else if (byte_addr[15:3] == 13'((BLOCK + 16'h280) >> 3)) begin
      {t.en, t.rid_en} = value[33:32];
      for (int k = 0; k < NUM_RID; k++) t.rid_valid[k] = value[k];
    end else if (byte_addr[15:3] == 13'((BLOCK + 16'h288) >> 3)) begin
      for (int k = 0; k < NUM_PASID; k++) t.valid[k] = value[k];
    end else if (byte_addr >= PASID_BLOCK && byte_addr < PASID_BLOCK + 16'(16 * NUM_PASID)) begin
      i = (byte_addr - PASID_BLOCK) / 16;
      if (byte_addr[3]) begin
        t.xlat[i]  = value[PASID_W-1:0];
        t.guest[i] = TRACK_EN ? value[26:24] : '0;
      end else begin
        t.src[i] = value[PASID_W-1:0];
        t.rid[i] = value[47:32];
      end
    end
    return t;
  endfunction

  function automatic void table_apply(logic [15:0] byte_addr, logic [63:0] wdata,
                                      logic [7:0] strb, int at);
    tables_t next;
    next = table_merge(tables_now(), byte_addr, wdata, strb);
    next.from_cycle = at + 2;
    table_hist.push_back(next);
  endfunction

  task automatic table_write(int ch, logic [15:0] byte_addr, logic [63:0] wdata, logic [7:0] strb,
                             output int at);
    csr_write(ch, byte_addr, wdata, strb, at);
    table_apply(byte_addr, wdata, strb, at);
  endtask

  task automatic program_segment(int i, logic [63:0] base, bit valid);
    int at;
    table_write(1, BLOCK + 16'h100 + 16'(8 * i), {base[63:12], 11'h0, valid}, 8'hFF, at);
  endtask

  task automatic program_rid(int i, logic [15:0] src, logic [15:0] xid);
    int at;
    table_write(0, BLOCK + 16'h200 + 16'(4 * i), {xid, src, xid, src}, (i % 2) ? 8'hF0 : 8'h0F,
                at);
  endtask

  task automatic program_rid_ctrl(logic [31:0] valid, bit enable);
    int at;
    table_write(0, BLOCK + 16'h280, {30'h0, tables_now().en, enable, valid}, 8'hFF, at);
  endtask

  task automatic program_pasid(int i, logic [15:0] rid, logic [PASID_W-1:0] src,
                               logic [PASID_W-1:0] xlat, logic [GUEST_W-1:0] guest,
                               int ch = 0);
    int at;
    table_write(ch, PASID_BLOCK + 16'(16 * i), {16'h0, rid, 12'h0, src}, 8'hFF, at);
    table_write(1 - ch, PASID_BLOCK + 16'(16 * i + 8), {32'h0, 5'h0, guest, 4'h0, xlat}, 8'h0F,
                at);
  endtask

  task automatic program_pasid_ctrl(logic [31:0] valid, bit enable, output int at);
    table_write(0, BLOCK + 16'h288, {32'h0, valid}, 8'h0F, at);
    table_write(1, BLOCK + 16'h280, {30'h0, enable, tables_now().rid_en, 32'h0}, 8'hF0, at);
  endtask

  function automatic logic [PFX_W-1:0] pasid_dword(logic [PASID_W-1:0] pasid);
    return {PFX_PASID, 1'($urandom), 1'($urandom), 2'($urandom), pasid};
  endfunction

  // bench-side header encode and decode
  function automatic logic [HDR_W-1:0] encode(tlp_t t);
    logic [31:0] dw0;
    logic [31:0] dw1;
    logic [31:0] dw2;
    logic [31:0] dw3;
    dw0 = {t.ft, 1'b0, 3'h0, 1'b0, 1'b0, 1'b0, 1'b0, t.td, t.ep, 2'b00, 2'b00, t.length};
    dw1 = {t.req_id, t.tag, t.last_be, t.first_be};
    if (t.ft[5]) begin
      dw2 = t.addr[63:32];
      dw3 = {t.addr[31:2], t.hint};
    end else begin
      dw2 = {t.addr[31:2], t.hint};
      dw3 = $urandom;
    end
    return {dw3, dw2, dw1, dw0};
  endfunction

  function automatic tlp_kind_e kind_of(logic [7:0] ft);
    if (ft == 8'h40 || ft == 8'h60) return TK_MWR;
    if (ft == 8'h00 || ft == 8'h20) return TK_MRD;
    if (ft == 8'h0A || ft == 8'h4A) return TK_CPL;
    if (ft == 8'h0B || ft == 8'h4B) return TK_CPL_UNSUP;
    if (ft inside {8'h01, 8'h21, 8'h02, 8'h42, 8'h04, 8'h44, 8'h05, 8'h45, 8'h4C, 8'h6C, 8'h4D,
                   8'h6D, 8'h4E, 8'h6E})
      return TK_NP_UNSUP;
    if ((ft[7:5] == 3'b001 || ft[7:5] == 3'b011) && ft[4:3] == 2'b10) return TK_MSG;
    return TK_MALFORMED;
  endfunction

  function automatic int payload_of(tlp_t t);
    if (!t.ft[6]) return 0;
    return (t.length == 0) ? 1024 : int'(t.length);
  endfunction

  function automatic tlp_hdr_t decode(tlp_t t);
    tlp_hdr_t h;
    h = '0;
    h.kind = kind_of(t.ft);
    h.fmt_type = t.ft;
    h.is_4dw = t.ft[5];
    h.has_data = t.ft[6];
    h.td = t.td;
    h.ep = t.ep;
    h.length = t.length;
    h.req_id = t.req_id;
    h.tag = {2'b00, t.tag};
    h.last_be = t.last_be;
    h.first_be = t.first_be;
    h.addr = t.ft[5] ? {t.addr[63:2], 2'b00} : {32'h0, t.addr[31:2], 2'b00};
    return h;
  endfunction

  // reference model of one TLP, with the configuration its sop saw
  function automatic expect_t predict(tlp_t t, int ing_cycle);
    expect_t e;
    tlp_kind_e kind;
    logic [63:0] addr;
    logic [63:0] taddr;
    logic [63:0] offset;
    logic [63:0] index;
    int hit;
    bit miss;
    bit sop_bad;
    bit reg_hit;
    bit reg_ok;
    win_t w;
    logic [31:0] dw0;
    logic [15:0] new_id;
    bit rid_found;
    tables_t pt;
    bit pasid_use;
    bit pasid_found;
    logic [PASID_W-1:0] pasid_new;
    logic [GUEST_W-1:0] pasid_guest;
    bit pfx_bad;

    e = '{route: RT_DROP, status: CPL_UR, etype: ERR_UR_WIN_MISS, default: '0};
    kind = kind_of(t.ft);
    e.raw_hdr = encode(t);
    e.hdr = decode(t);
    addr = e.hdr.addr;
    e.posted = kind inside {TK_MWR, TK_MSG, TK_MALFORMED};
    sop_bad = t.bad && payload_of(t) <= 12;
    reg_hit = (kind inside {TK_MWR, TK_MRD}) && cfg_own.mem_space_en &&
        addr[63:16] == REG_BAR[63:16];
    reg_ok = (t.length == 1) || (t.length == 2 && addr[2] == 1'b0);

    // window lookup
    pt = tables_at(ing_cycle);
    hit = -1;
    for (int i = NUM_WIN - 1; i >= 0; i--) begin
      w = windows_at(ing_cycle, i);
      if (w.en && addr >= w.base && addr <= w.limit) hit = i;
    end
    miss = (hit < 0);
    if (!miss) begin
      w = windows_at(ing_cycle, hit);
      offset = addr - w.base;
      if (hit == 0 && w.seg) begin
        index = offset >> w.shift;
        if (index >= 32 || !pt.seg_valid[index[4:0]]) miss = 1;
        else taddr = pt.seg_base[index[4:0]] + (offset & ((64'd1 << w.shift) - 1));
        e.seg_used = !miss;
      end else begin
        taddr = w.xlat + offset;
      end
    end

    // requester ID
    rid_found = 0;
    new_id = PEER_BDF;
    for (int i = NUM_RID - 1; i >= 0; i--) begin
      if (pt.rid_valid[i] && pt.rid_src[i] == t.req_id) begin
        rid_found = 1;
        new_id = pt.rid_xlat[i];
      end
    end
    if (!pt.rid_en) new_id = PEER_BDF;

    // PASID, lowest matching entry
    pfx_bad = t.pfx_valid && t.pfx[31:24] != PFX_PASID;
    pasid_use = t.pfx_valid && pt.en;
    pasid_found = 0;
    pasid_new = t.pfx[PASID_W-1:0];
    pasid_guest = '0;
    for (int i = NUM_PASID - 1; i >= 0; i--) begin
      if (pt.valid[i] && pt.rid[i] == t.req_id && pt.src[i] == t.pfx[PASID_W-1:0]) begin
        pasid_found = 1;
        if (pasid_use) pasid_new = pt.xlat[i];
        pasid_guest = pt.guest[i];
      end
    end
    e.rid_found = pt.rid_en && rid_found;
    e.pasid_found = pasid_use && pasid_found;
    e.raw_pfx_valid = t.pfx_valid;
    e.raw_pfx = t.pfx_valid ? t.pfx : '0;
    e.pfx = '0;
    if (t.pfx_valid) begin
      e.pfx = '{present: 1'b1, priv: t.pfx[23], exe: t.pfx[22], pasid: pasid_new};
    end

    // routing
    if (kind inside {TK_CPL, TK_CPL_UNSUP}) begin
      e.route = RT_NONE;
    end else if (t.hdr_err) begin
      e.route = (kind == TK_MRD && t.hdr_err_type == ERR_OVERSIZE) ? RT_LOCAL : RT_DROP;
    end else if (pfx_bad) begin
      e.route = e.posted ? RT_DROP : RT_LOCAL;
      e.err   = 1;
      e.etype = ERR_UR_PREFIX;
    end else if (kind == TK_MSG) begin
      e.route = RT_MSG;
    end else if (kind == TK_NP_UNSUP) begin
      e.route = RT_LOCAL;
      e.err   = 1;
      e.etype = ERR_UNSUP_TYPE;
    end else if (kind == TK_MALFORMED) begin
      e.route = RT_DROP;
    end else if (reg_hit) begin
      if (reg_ok) begin
        e.route  = (kind == TK_MWR) ? RT_REG_WR : RT_REG_RD;
        e.status = CPL_SC;
      end else begin
        e.route = (kind == TK_MWR) ? RT_DROP : RT_LOCAL;
        e.status = CPL_CA;
        e.err = 1;
        e.etype = ERR_REG_ACCESS;
      end
    end else begin
      e.err = 1;
      if (peer_contained) e.etype = ERR_CONTAINED_DROP;
      else if (!cfg_peer.bus_master_en) e.etype = ERR_BME_DROP;
      else if (miss) e.etype = ERR_UR_WIN_MISS;
      else if (pt.rid_en && !rid_found) e.etype = ERR_UR_RID;
      else if (pasid_use && !pasid_found) e.etype = ERR_UR_PASID;
      else e.err = 0;
      if (!e.err) e.route = (kind == TK_MWR) ? RT_FP : RT_NP;
      else e.route = (kind == TK_MWR) ? RT_DROP : RT_LOCAL;
    end
    if (sop_bad && e.route != RT_NONE && e.route != RT_FP) begin
      e.route = RT_DROP;
      e.err   = 0;
    end

    // rewritten header
    if (e.route inside {RT_FP, RT_NP}) begin
      dw0 = e.raw_hdr[31:0];
      dw0[29] = (taddr[63:32] != 0);
      dw0[15] = 1'b0;
      e.new_hdr[31:0] = dw0;
      e.new_hdr[63:32] = {new_id, e.raw_hdr[47:32]};
      if (taddr[63:32] != 0) begin
        e.new_hdr[95:64]  = taddr[63:32];
        e.new_hdr[127:96] = {taddr[31:2], t.hint};
      end else begin
        e.new_hdr[95:64]  = {taddr[31:2], t.hint};
        e.new_hdr[127:96] = 32'h0;
      end
      e.guest = (pasid_use && pasid_found) ? pasid_guest : w.guest;
      e.parity = t.parity_vec[e.guest];
      e.track = TRACK_EN && e.route == RT_FP && w.tracked && !sop_bad &&
          t.track_vec[e.guest] && (t.first_be != 0 || t.last_be != 0);
      e.key = {3'(hit), taddr[63:21]};
      e.page = taddr[20:12];
    end

    // register access
    if (t.length == 2) begin
      e.reg_strb = {t.last_be, t.first_be};
    end else begin
      e.reg_strb = addr[2] ? {t.first_be, 4'h0} : {4'h0, t.first_be};
    end
    return e;
  endfunction

  // expected outputs, keyed by the cycle they appear
  fp_beat_t fp_expect[int];
  expect_t sop_expect[int];
  bit desc_expect[int];
  bit desc_drop_expect[int];
  expect_t desc_info[int];
  int exp_p_hdr = 0;
  int exp_p_data = 0;
  int exp_np_hdr = 0;
  int exp_np_data = 0;
  int got_p_hdr = 0;
  int got_p_data = 0;
  int got_np_hdr = 0;
  int got_np_data = 0;
  int sent = 0;
  int last_sop_cycle = 0;
  int got_drop_np = 0;
  int got_local_cpl = 0;
  int got_fwd_np = 0;

  function automatic void count_credits(expect_t e, int payload);
    int data_cr;
    data_cr = (payload + 3) / 4;
    case (e.route)
      RT_REG_WR, RT_MSG: begin
        exp_p_hdr += 1;
        exp_p_data += data_cr;
      end
      RT_REG_RD, RT_LOCAL: exp_np_data += data_cr;
      RT_DROP: begin
        if (e.posted) begin
          exp_p_hdr += 1;
          exp_p_data += data_cr;
        end else begin
          exp_np_hdr += 1;
          exp_np_data += data_cr;
        end
      end
      default: ;
    endcase
  endfunction

  task automatic ing_idle();
    for (int lane = 0; lane < LANES; lane++) begin
      ing.valid[lane] = 1'b0;
      ing.sop[lane] = 1'b0;
      ing.eop[lane] = 1'b0;
      ing.bad[lane] = 1'b0;
      ing.hdr_err[lane] = 1'b0;
      ing.reg_hit[lane] = 1'b0;
      ing.data[lane] = {16{$urandom}};
    end
  endtask

  // Drive one TLP from the next cycle on, one beat per cycle. The x16 build sends it half by
  // half instead.
  task automatic send(tlp_t t);
    if (LANES > 1) send_halves(t);
    else send_beats(t);
  endtask

  task automatic send_beats(tlp_t t);
    int payload;
    int beats;
    int last_dw;
    logic [31:0] words[];
    logic [DATA_W-1:0] beat;
    expect_t e;
    int sop_cycle;
    fp_beat_t fb;

    payload = payload_of(t);
    beats   = (payload <= 12) ? 1 : 1 + (payload - 12 + 15) / 16;
    last_dw = (payload <= 12) ? payload + 4 : ((payload - 13) % 16) + 1;
    words   = new[payload];
    foreach (words[i]) words[i] = $urandom;

    for (int b = 0; b < beats; b++) begin
      @(negedge clk);
      if (b == 0) begin
        sop_cycle = cycle;
        last_sop_cycle = cycle;
        e = predict(t, cycle);
        sent++;
      end
      beat = {16{$urandom}};
      if (b == 0) begin
        beat[HDR_W-1:0] = e.raw_hdr;
        for (int k = 0; k < 12 && k < payload; k++) beat[HDR_W+32*k+:32] = words[k];
      end else begin
        for (int k = 0; k < 16 && 12 + 16 * (b - 1) + k < payload; k++) begin
          beat[32*k+:32] = words[12+16*(b-1)+k];
        end
      end
      ing.valid[0] = 1'b1;
      ing.sop[0] = (b == 0);
      ing.eop[0] = (b == beats - 1);
      ing.data[0] = beat;
      ing.dw_count[0] = (b == beats - 1) ? DW_CNT_W'(last_dw) : DW_CNT_W'(16);
      ing.bad[0] = (b == beats - 1) && t.bad;
      ing.hdr[0] = (b == 0) ? e.hdr : tlp_hdr_t'({$urandom, $urandom, $urandom, $urandom,
                                                $urandom, $urandom});
      ing.payload_dw[0] = (b == 0) ? 11'(payload) : 11'($urandom);
      ing.reg_hit[0] = (b == 0) && (e.hdr.kind inside {TK_MWR, TK_MRD}) && cfg_own.mem_space_en &&
          e.hdr.addr[63:16] == REG_BAR[63:16];
      ing.hdr_err[0] = (b == 0) && t.hdr_err;
      ing.hdr_err_type[0] = t.hdr_err_type;
      ing.parity = (b == 0) ? t.parity_vec : MAX_GUESTS'($urandom);
      ing.track_en = (b == 0) ? t.track_vec : MAX_GUESTS'($urandom);
      ing.pfx_valid[0] = (b == 0) ? t.pfx_valid : 1'($urandom);
      ing.pfx[0] = (b == 0) ? t.pfx : $urandom;
      if (kind_of(t.ft) == TK_MWR) note_busy(t.parity_vec);

      if (b == 0) begin
        sop_expect[cycle+LATENCY] = e;
        count_credits(e, payload);
        if (e.route == RT_REG_WR) begin
          e.reg_wdata = (t.length == 2) ? {words[1], words[0]} :
              (e.hdr.addr[2] ? {words[0], 32'h0} : {32'h0, words[0]});
          sop_expect[cycle+LATENCY] = e;
        end
      end
      if (e.route == RT_FP) begin
        fb.valid = 1;
        fb.sop = (b == 0);
        fb.eop = (b == beats - 1);
        fb.data = (b == 0) ? {beat[DATA_W-1:HDR_W], e.new_hdr} : beat;
        fb.dw_count = ing.dw_count[0];
        fb.bad = fb.eop && t.bad;
        fb.tracked = fb.eop && e.track && !t.bad;
        fb.payload_dw = 11'(payload);
        fb.pfx = (b == 0) ? e.pfx : '0;
        fp_expect[cycle+LATENCY] = fb;
      end
      if (e.track && b == beats - 1) begin
        if (t.bad) desc_drop_expect[cycle+LATENCY] = 1;
        else desc_expect[cycle+LATENCY] = 1;
        desc_info[cycle+LATENCY] = e;
      end
    end
    @(negedge clk);
    ing_idle();
  endtask

  // Posted writes at the translation input in each cycle, by guest and parity. pipe_busy
  // covers them from that cycle to the cycle they reach the FP write, five cycles later.
  localparam int BUSY_CYCLES = 6;
  logic [MAX_GUESTS-1:0][1:0] busy_in[int];

  function automatic void note_busy(logic [MAX_GUESTS-1:0] parity_vec);
    logic [MAX_GUESTS-1:0][1:0] value;
    value = busy_in.exists(cycle) ? busy_in[cycle] : '0;
    for (int g = 0; g < MAX_GUESTS; g++) value[g][parity_vec[g]] = 1'b1;
    busy_in[cycle] = value;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      logic [MAX_GUESTS-1:0][1:0] want;
      want = '0;
      for (int k = 0; k < BUSY_CYCLES; k++) begin
        if (busy_in.exists(cycle - k)) want |= busy_in[cycle-k];
      end
      check(desc.pipe_busy == want, $sformatf(
            "pipe_busy got %h expected %h", desc.pipe_busy, want));
      busy_in.delete(cycle - BUSY_CYCLES);
    end
  end

  // x16 build: both halves of a beat checked on their own lanes; the counts of beats and
  // cycles in which both lanes did the same thing show that the tests reached them
  int pair_sops = 0;
  int pair_regs = 0;
  int pair_desc = 0;
  int pair_np = 0;
  int pair_lreq = 0;
  int pair_fp_sops = 0;
  int late_lane_sops = 0;
  int pair_seg = 0;
  int pair_rid = 0;
  int pair_pasid = 0;
  int pair_window = 0;
  expect_t beat_first;

  // output monitor, by lane
  always @(negedge clk) begin
    if (rst_n) begin
      got_p_hdr += cr_rel.p_hdr;
      got_p_data += cr_rel.p_data;
      got_np_hdr += cr_rel.np_hdr;
      got_np_data += cr_rel.np_data;
      check(cr_rel.cpl_hdr == 0 && cr_rel.cpl_data == 0, "completion credits released");
      if (LANES > 1) begin
        pair_regs += int'(regs.valid == '1);
        pair_desc += int'(desc.valid == '1);
        pair_np += int'(np.valid == '1);
        pair_lreq += int'(lreq.valid == '1);
        pair_fp_sops += int'((fp.valid & fp.sop) == '1);
      end

      for (int lane = 0; lane < LANES; lane++) begin
        int key;
        key = cycle * LANES + lane;
        got_drop_np += int'(cnt[lane].drop_np);
        got_local_cpl += int'(cnt[lane].local_cpl);
        got_fwd_np += int'(cnt[lane].fwd_np);

        // FP halves
        if (fp_expect.exists(key)) begin
          fp_beat_t fb;
          fb = fp_expect[key];
          fp_expect.delete(key);
          check(fp.valid[lane] && fp.sop[lane] == fb.sop && fp.eop[lane] == fb.eop, $sformatf(
                "FP framing, lane %0d", lane));
          check(fp.data[lane] == fb.data, $sformatf(
                "FP data, lane %0d, header got %h expected %h", lane, fp.data[lane][127:0],
                fb.data[127:0]));
          check(!fb.eop || fp.dw_count[lane] == fb.dw_count, "FP dw_count");
          check(!fb.eop || (fp.bad[lane] == fb.bad && fp.tracked[lane] == fb.tracked),
                "FP bad or tracked");
          check(!fb.sop || fp.payload_dw[lane] == fb.payload_dw, "FP payload_dw");
          check(fp.pfx[lane] == fb.pfx, $sformatf(
                "FP prefix, lane %0d, got %p expected %p", lane, fp.pfx[lane], fb.pfx));
        end else begin
          check(!fp.valid[lane], $sformatf("unexpected FP half, lane %0d", lane));
        end

        // sop decisions
        if (sop_expect.exists(key)) begin
          expect_t e;
          e = sop_expect[key];
          sop_expect.delete(key);
          check(np.valid[lane] == (e.route == RT_NP), $sformatf(
                "np.valid[%0d], route %s", lane, e.route.name()));
          if (e.route == RT_NP) begin
            check(np.hdr[lane] == e.new_hdr, $sformatf(
                  "NP header, lane %0d, got %h expected %h", lane, np.hdr[lane], e.new_hdr));
            check(np.orig_req_id[lane] == e.hdr.req_id && np.orig_tag[lane] == e.hdr.tag,
                  "NP original ID");
            check(np.pfx[lane] == e.pfx, $sformatf(
                  "NP prefix, lane %0d, got %p expected %p", lane, np.pfx[lane], e.pfx));
          end
          check(regs.valid[lane] == (e.route inside {RT_REG_WR, RT_REG_RD}), $sformatf(
                "regs.valid[%0d], route %s", lane, e.route.name()));
          if (e.route inside {RT_REG_WR, RT_REG_RD}) begin
            check(regs.write[lane] == (e.route == RT_REG_WR), "regs.write");
            check(regs.addr[lane] == e.hdr.addr[15:3], "regs.addr");
            check(regs.strb[lane] == e.reg_strb, "regs.strb");
            check(e.route != RT_REG_WR || regs.wdata[lane] == e.reg_wdata, $sformatf(
                  "regs.wdata[%0d] got %h expected %h", lane, regs.wdata[lane], e.reg_wdata));
          end
          check(lreq.valid[lane] == (e.route inside {RT_LOCAL, RT_REG_RD}), $sformatf(
                "lreq.valid[%0d], route %s", lane, e.route.name()));
          if (e.route inside {RT_LOCAL, RT_REG_RD}) begin
            check(lreq.status[lane] == e.status, $sformatf(
                  "lreq.status[%0d] got %0d expected %0d", lane, lreq.status[lane], e.status));
            check(lreq.reg_read[lane] == (e.route == RT_REG_RD), "lreq.reg_read");
            check(lreq.hdr[lane] == e.hdr, "lreq.hdr");
          end
          check(err[lane].valid == e.err, $sformatf(
                "err[%0d].valid, expected %0d", lane, e.err));
          if (e.err) begin
            check(err[lane].etype == e.etype, $sformatf(
                  "err[%0d] type got %s expected %s", lane, err[lane].etype.name(),
                  e.etype.name()));
            check(err[lane].side == SIDE_C && err[lane].hdr == e.raw_hdr, "err side or header");
            check(err[lane].pfx_valid == e.raw_pfx_valid && err[lane].pfx == e.raw_pfx,
                  $sformatf("err[%0d] prefix got %0d %h expected %0d %h", lane,
                            err[lane].pfx_valid, err[lane].pfx, e.raw_pfx_valid, e.raw_pfx));
          end
          check(
              cnt[lane].fwd_p == (e.route == RT_FP) && cnt[lane].fwd_np == (e.route == RT_NP) &&
                  cnt[lane].drop_p == (e.route == RT_DROP && e.posted) &&
                  cnt[lane].drop_np == (!e.posted && (e.route == RT_DROP ||
                                                      (e.route == RT_LOCAL && e.status != CPL_SC))) &&
                  cnt[lane].msg == (e.route == RT_MSG) &&
                  cnt[lane].local_cpl == (e.route inside {RT_LOCAL, RT_REG_RD}) &&
                  !cnt[lane].fwd_cpl && !cnt[lane].drop_cpl,
              $sformatf("counter event, lane %0d", lane));
          check(desc.pend_inc[lane] == e.track, $sformatf("pend_inc[%0d]", lane));
          check(!e.track || (desc.pend_inc_parity[lane] == e.parity &&
                             desc.pend_inc_guest[lane] == e.guest), "pend_inc parity or guest");
        end else begin
          check(!np.valid[lane] && !regs.valid[lane] && !lreq.valid[lane] && !err[lane].valid &&
                    cnt[lane] == '0 && !desc.pend_inc[lane], $sformatf(
                "unexpected sop output, lane %0d", lane));
        end

        // descriptors
        if (desc_expect.exists(key) || desc_drop_expect.exists(key)) begin
          expect_t e;
          e = desc_info[key];
          check(desc.valid[lane] == desc_expect.exists(key), $sformatf("desc.valid[%0d]", lane));
          check(desc.pend_drop[lane] == desc_drop_expect.exists(key), $sformatf(
                "pend_drop[%0d]", lane));
          if (desc.valid[lane]) begin
            check(desc.key[lane] == e.key && desc.page[lane] == e.page, $sformatf(
                  "descriptor, lane %0d, key %h page %h expected %h %h", lane, desc.key[lane],
                  desc.page[lane], e.key, e.page));
            check(desc.parity[lane] == e.parity && desc.guest[lane] == e.guest, $sformatf(
                  "descriptor parity %0d guest %0d, expected %0d %0d", desc.parity[lane],
                  desc.guest[lane], e.parity, e.guest));
          end
          desc_expect.delete(key);
          desc_drop_expect.delete(key);
          desc_info.delete(key);
        end else begin
          check(!desc.valid[lane] && !desc.pend_drop[lane], $sformatf(
                "unexpected descriptor, lane %0d", lane));
        end
      end
    end
  end

  // Half stream of the x16 build. A TLP takes the next free halves in the order low, high,
  // next beat's low, after up to idle_halves idle ones, and a TLP that follows another at once
  // shares its beat. Inputs are cleared after each clock edge, so a half is driven only in the
  // cycle that it is placed in.
  int idle_halves = 0;
  int slot_cycle = -1;
  realtime slot_time = -1.0;
  int slot_lane = 0;
  bit slot_sop = 0;

  always @(posedge clk) begin
    if (LANES > 1) begin
      #0.2;
      for (int lane = 0; lane < LANES; lane++) begin
        ing.valid[lane] = 1'b0;
        ing.sop[lane] = 1'b0;
        ing.eop[lane] = 1'b0;
        ing.bad[lane] = 1'b0;
        ing.hdr_err[lane] = 1'b0;
        ing.reg_hit[lane] = 1'b0;
      end
    end
  end

  // the next free half, in this cycle if the last TLP left one, else at the next negedge
  task automatic next_half(output int lane);
    if (!(slot_cycle == cycle && slot_time == $realtime && slot_lane < LANES)) begin
      @(negedge clk);
      slot_cycle = cycle;
      slot_time = $realtime;
      slot_lane = 0;
      slot_sop = 0;
      ing.parity = MAX_GUESTS'($urandom);
      ing.track_en = MAX_GUESTS'($urandom);
      for (int l = 0; l < LANES; l++) begin
        ing.data[l] = {16{$urandom}};
        ing.hdr[l] = tlp_hdr_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
        ing.payload_dw[l] = 11'($urandom);
        ing.pfx_valid[l] = 1'($urandom);
        ing.pfx[l] = $urandom;
      end
    end
    lane = slot_lane;
    slot_lane++;
  endtask

  task automatic send_halves(tlp_t t);
    int payload;
    int halves;
    int last_dw;
    int lane;
    int key;
    logic [31:0] words[];
    logic [DATA_W-1:0] half;
    expect_t e;
    fp_beat_t fb;

    payload = payload_of(t);
    halves  = (payload <= 12) ? 1 : 1 + (payload - 12 + 15) / 16;
    last_dw = (payload <= 12) ? payload + 4 : ((payload - 13) % 16) + 1;
    words   = new[payload];
    foreach (words[i]) words[i] = $urandom;

    if (idle_halves > 0) repeat ($urandom_range(0, idle_halves)) next_half(lane);

    for (int h = 0; h < halves; h++) begin
      next_half(lane);
      key = cycle * LANES + lane;
      if (h == 0) begin
        // the parity and enable snapshots belong to the beat
        if (slot_sop) begin
          t.parity_vec = ing.parity;
          t.track_vec = ing.track_en;
          pair_sops++;
        end else begin
          ing.parity = t.parity_vec;
          ing.track_en = t.track_vec;
        end
        late_lane_sops += int'(lane != 0);
        last_sop_cycle = cycle;
        e = predict(t, cycle);
        sent++;
        if (slot_sop) begin
          pair_seg += int'(beat_first.seg_used && e.seg_used);
          pair_rid += int'(beat_first.rid_found && e.rid_found);
          pair_pasid += int'(beat_first.pasid_found && e.pasid_found);
          pair_window += int'(beat_first.route inside {RT_FP, RT_NP} &&
                              e.route inside {RT_FP, RT_NP});
        end
        beat_first = e;
        slot_sop = 1;
      end
      half = {16{$urandom}};
      if (h == 0) begin
        half[HDR_W-1:0] = e.raw_hdr;
        for (int k = 0; k < 12 && k < payload; k++) half[HDR_W+32*k+:32] = words[k];
      end else begin
        for (int k = 0; k < 16 && 12 + 16 * (h - 1) + k < payload; k++) begin
          half[32*k+:32] = words[12+16*(h-1)+k];
        end
      end
      ing.valid[lane] = 1'b1;
      ing.sop[lane] = (h == 0);
      ing.eop[lane] = (h == halves - 1);
      ing.data[lane] = half;
      ing.dw_count[lane] = (h == halves - 1) ? DW_CNT_W'(last_dw) : DW_CNT_W'(16);
      ing.bad[lane] = (h == halves - 1) && t.bad;
      if (h == 0) ing.hdr[lane] = e.hdr;
      if (h == 0) ing.payload_dw[lane] = 11'(payload);
      ing.reg_hit[lane] = (h == 0) && (e.hdr.kind inside {TK_MWR, TK_MRD}) &&
          cfg_own.mem_space_en && e.hdr.addr[63:16] == REG_BAR[63:16];
      ing.hdr_err[lane] = (h == 0) && t.hdr_err;
      ing.hdr_err_type[lane] = t.hdr_err_type;
      if (h == 0) ing.pfx_valid[lane] = t.pfx_valid;
      if (h == 0) ing.pfx[lane] = t.pfx;
      if (kind_of(t.ft) == TK_MWR) note_busy(t.parity_vec);

      if (h == 0) begin
        count_credits(e, payload);
        if (e.route == RT_REG_WR) begin
          e.reg_wdata = (t.length == 2) ? {words[1], words[0]} :
              (e.hdr.addr[2] ? {words[0], 32'h0} : {32'h0, words[0]});
        end
        sop_expect[key+LATENCY*LANES] = e;
      end
      if (e.route == RT_FP) begin
        fb.valid = 1;
        fb.sop = (h == 0);
        fb.eop = (h == halves - 1);
        fb.data = (h == 0) ? {half[DATA_W-1:HDR_W], e.new_hdr} : half;
        fb.dw_count = ing.dw_count[lane];
        fb.bad = fb.eop && t.bad;
        fb.tracked = fb.eop && e.track && !t.bad;
        fb.payload_dw = 11'(payload);
        fb.pfx = (h == 0) ? e.pfx : '0;
        fp_expect[key+LATENCY*LANES] = fb;
      end
      if (e.track && h == halves - 1) begin
        if (t.bad) desc_drop_expect[key+LATENCY*LANES] = 1;
        else desc_expect[key+LATENCY*LANES] = 1;
        desc_info[key+LATENCY*LANES] = e;
      end
    end
  endtask

  // random stimulus helpers
  function automatic tlp_t mk_write(logic [63:0] addr, int dwords);
    tlp_t t;
    t = '{
        ft: (addr[63:32] != 0 || $urandom_range(0, 3) == 0) ? FT_MWR64 : FT_MWR32,
        addr: addr,
        length: 10'(dwords),
        req_id: 16'($urandom),
        tag: 8'($urandom),
        first_be: 4'hF,
        last_be: (dwords > 1) ? 4'hF : 4'h0,
        hint: 2'($urandom),
        hdr_err_type: ERR_MALFORMED,
        parity: 1'($urandom),
        parity_vec: MAX_GUESTS'($urandom),
        track_vec: '1,
        default: '0
    };
    return t;
  endfunction

  function automatic tlp_t mk_read(logic [63:0] addr, int dwords);
    tlp_t t;
    t = mk_write(addr, dwords);
    t.ft = t.ft & 8'h3F;
    return t;
  endfunction

  function automatic logic [63:0] rand_addr_in(win_t w);
    logic [63:0] span;
    logic [63:0] pick;
    span = w.limit - w.base;
    pick = {$urandom, $urandom} % (span + 1);
    return (w.base + pick) & ~64'h3;
  endfunction

  function automatic win_t rand_window(int w);
    win_t v;
    logic [63:0] size;
    v.base = {$urandom_range(0, 3) == 0 ? 32'h0 : 32'($urandom_range(1, 255)), 32'($urandom)};
    v.base[11:0] = '0;
    size = 64'(($urandom_range(1, 1 << 12))) << 12;
    v.limit = v.base + size - 1;
    v.xlat = {$urandom_range(0, 1) ? 32'h0 : 32'($urandom), 32'($urandom)};
    v.xlat[11:0] = '0;
    v.en = 1;
    v.tracked = $urandom_range(0, 1);
    v.seg = 0;
    v.shift = 12;
    v.guest = GUEST_W'($urandom);
    return v;
  endfunction

  // keeps a write inside one 4 KiB page
  function automatic int fit_dwords(logic [63:0] addr, int want);
    int room;
    room = (4096 - int'(addr[11:0])) / 4;
    return (want < room) ? want : room;
  endfunction

  task automatic wait_drain();
    repeat (LATENCY + 4) @(negedge clk);
  endtask

  // tests
  task automatic test_regs();
    logic [63:0] value;
    logic [63:0] expect_value;
    logic [31:0] mask_ctrl;
    int at;
    for (int w = 0; w < NUM_WIN; w++) begin
      for (int pair = 0; pair < 3; pair++) begin
        value = {$urandom, $urandom};
        csr_write(w % 2, BLOCK + 16'(32 * w + 8 * pair), value, 8'hFF, at);
        csr_read(1 - w % 2, BLOCK + 16'(32 * w + 8 * pair), expect_value);
        value[11:0] = (pair == 1) ? 12'hFFF : 12'h000;
        check(expect_value == value, $sformatf(
              "window %0d pair %0d read %h expected %h", w, pair, expect_value, value));
      end
      csr_write(0, BLOCK + 16'(32 * w + 24), {32'hFFFF_FFFF, 32'hFFFF_FFFE}, 8'hFF, at);
      repeat (6) @(negedge clk);
      csr_read(0, BLOCK + 16'(32 * w + 24), value);
      mask_ctrl = {13'h0, {GUEST_W{TRACK_EN}}, 14'h0, TRACK_EN, 1'b0};
      if (w == 0 && SEGMENT_EN) mask_ctrl |= 32'h0000_3F04;
      check(value == {32'h0, mask_ctrl}, $sformatf("window %0d CTRL read %h", w, value));
      repeat (6) @(negedge clk);
    end

    // held writes while the commit travels
    csr_write(0, BLOCK + 16'h0038, 64'h1, 8'h0F, at);
    csr_idle();
    csr.req = 2'b11;
    csr.write = 2'b10;
    csr.addr[0] = 13'((BLOCK + 16'h0038) >> 3);
    csr.addr[1] = 13'((BLOCK + 16'h0020) >> 3);
    csr.strb[1] = 8'h0F;
    csr.wdata[1] = 64'hAAAA_5000;
    @(negedge clk);
    check(csr.rdata[0][32], "WSTATUS busy after a commit");
    csr_idle();
    csr.req[0]  = 1'b1;
    csr.addr[0] = 13'((BLOCK + 16'h0020) >> 3);
    @(negedge clk);
    csr_idle();
    check(csr.rdata[0][31:0] != 32'hAAAA_5000, "shadow write applied while busy");
    repeat (8) @(negedge clk);
    csr_read(0, BLOCK + 16'h0038, value);
    check(!value[32], "WSTATUS busy stays set");
    csr_read(0, BLOCK + 16'h0020, value);
    check(value[31:0] == 32'hAAAA_5000, "held shadow write lost");

    // tables, byte strobes and unmapped offsets
    for (int i = 0; i < NUM_SEG; i++) begin
      value = {$urandom, $urandom};
      csr_write(i % 2, BLOCK + 16'h100 + 16'(8 * i), value, 8'hFF, at);
      csr_read(0, BLOCK + 16'h100 + 16'(8 * i), expect_value);
      check(expect_value == (SEGMENT_EN ? (value & 64'hFFFF_FFFF_FFFF_F001) : 64'h0), $sformatf(
            "segment %0d read %h", i, expect_value));
    end
    for (int i = 0; i < NUM_RID; i += 2) begin
      value = {$urandom, $urandom};
      csr_write(1, BLOCK + 16'h200 + 16'(4 * i), value, 8'hFF, at);
      csr_write(0, BLOCK + 16'h200 + 16'(4 * i), 64'h0000_0000_00CC_0000, 8'h04, at);
      csr_read(1, BLOCK + 16'h200 + 16'(4 * i), expect_value);
      value[23:16] = 8'hCC;
      check(expect_value == value, $sformatf("RID pair %0d read %h", i, expect_value));
    end
    csr_write(0, BLOCK + 16'h280, 64'hFFFF_FFFF_FFFF_FFFF, 8'hFF, at);
    csr_read(1, BLOCK + 16'h280, value);
    check(value == 64'h3_FFFF_FFFF, $sformatf("RID_VALID and XCTRL read %h", value));
    csr_write(1, BLOCK + 16'h288, 64'hFFFF_FFFF_A5A5_5A5A, 8'hFF, at);
    csr_read(0, BLOCK + 16'h288, value);
    check(value == 64'hA5A5_5A5A, $sformatf("PASID_VALID read %h", value));

    // PASID entries, every field and the reserved dword
    for (int i = 0; i < NUM_PASID; i++) begin
      logic [63:0] key;
      logic [63:0] xlat;
      key  = {$urandom, $urandom};
      xlat = {$urandom, $urandom};
      csr_write(i % 2, PASID_BLOCK + 16'(16 * i), key, 8'hFF, at);
      csr_write(1 - i % 2, PASID_BLOCK + 16'(16 * i + 8), xlat, 8'hFF, at);
      csr_read(0, PASID_BLOCK + 16'(16 * i), value);
      check(value == (key & 64'h0000_FFFF_000F_FFFF), $sformatf(
            "PASID %0d key read %h from %h", i, value, key));
      csr_read(1, PASID_BLOCK + 16'(16 * i + 8), value);
      check(value == {32'h0, xlat[31:0] & (TRACK_EN ? 32'h070F_FFFF : 32'h000F_FFFF)}, $sformatf(
            "PASID %0d translation read %h from %h", i, value, xlat));
    end
    csr_write(0, PASID_BLOCK + 16'h8, 64'h0000_0000_0012_3456, 8'h02, at);
    csr_read(1, PASID_BLOCK + 16'h8, value);
    check(value[15:8] == 8'h34, $sformatf("PASID byte write read %h", value));
    foreach (csr_unmapped[i]) begin
      csr_write(0, csr_unmapped[i], 64'hFFFF_FFFF_FFFF_FFFF, 8'hFF, at);
      csr_read(1, csr_unmapped[i], value);
      check(value == 0, $sformatf("offset %h read %h", csr_unmapped[i], value));
    end

    // both channels in one cycle, host first
    @(negedge clk);
    csr_idle();
    csr.req = 2'b11;
    csr.write = 2'b11;
    csr.addr[0] = 13'((BLOCK + 16'h200) >> 3);
    csr.addr[1] = 13'((BLOCK + 16'h200) >> 3);
    csr.strb = {8'h0F, 8'h0F};
    csr.wdata[0] = 64'h1111_1111;
    csr.wdata[1] = 64'h2222_2222;
    @(negedge clk);
    csr_idle();
    csr_read(0, BLOCK + 16'h200, value);
    check(value[31:0] == 32'h2222_2222, "chassis channel write not applied last");
  endtask

  task automatic setup_defaults();
    win_t w;
    for (int i = 0; i < NUM_WIN; i++) begin
      w = rand_window(i);
      w.base = {32'(i + 1), 32'h1000_0000};
      w.limit = w.base + 64'h00FF_FFFF;
      program_window(i, w, i % 2);
    end
  endtask

  task automatic test_windows();
    win_t w;
    tlp_t t;
    logic [63:0] addr;
    // one window below 4 GiB translating above it, and one the other way
    w = '{
        base: 64'h0000_0000_8000_0000,
        limit: 64'h0000_0000_80FF_FFFF,
        xlat: 64'h0000_0012_3400_0000,
        en: 1,
        tracked: 0,
        seg: 0,
        shift: 12,
        guest: 0
    };
    program_window(3, w);
    w = '{
        base: 64'h0000_0044_0000_0000,
        limit: 64'h0000_0044_0000_FFFF,
        xlat: 64'h0000_0000_0010_0000,
        en: 1,
        tracked: 0,
        seg: 0,
        shift: 12,
        guest: 0
    };
    program_window(6, w);
    for (int i = 0; i < NUM_WIN; i++) begin
      w = windows_at(cycle + 1, i);
      foreach (edge_offsets[k]) begin
        addr = (edge_offsets[k] >= 0) ? w.base + 64'(edge_offsets[k]) :
            w.limit + 64'(edge_offsets[k]) + 1;
        t = mk_write(addr, fit_dwords(addr, $urandom_range(1, 40)));
        send(t);
        t = mk_read(addr, fit_dwords(addr, $urandom_range(1, 32)));
        send(t);
      end
      for (int k = 0; k < 20; k++) begin
        addr = rand_addr_in(w);
        t = mk_write(addr, fit_dwords(addr, $urandom_range(1, 64)));
        send(t);
        t = mk_read(addr, fit_dwords(addr, $urandom_range(1, 32)));
        send(t);
      end
      // just outside
      send(mk_write(w.base - 4, 1));
      send(mk_read(w.limit + 1, 1));
    end

    // overlapping windows: the lower number wins
    w = '{
        base: 64'h0000_0000_4000_0000,
        limit: 64'h0000_0000_4FFF_FFFF,
        xlat: 64'h0000_0001_0000_0000,
        en: 1,
        tracked: 0,
        seg: 0,
        shift: 12,
        guest: 0
    };
    program_window(5, w);
    w.base = 64'h0000_0000_4800_0000;
    w.xlat = 64'h0000_0002_0000_0000;
    program_window(2, w);
    for (int k = 0; k < 40; k++) begin
      addr = 64'h4000_0000 + 64'($urandom_range(0, 32'h0FFF_FFFF)) & ~64'h3;
      send(mk_write(addr, fit_dwords(addr, $urandom_range(1, 16))));
    end
    // a disabled window does not hit
    w.en = 0;
    program_window(2, w);
    for (int k = 0; k < 10; k++) begin
      addr = 64'h4800_0000 + 64'($urandom_range(0, 32'h07FF_FFFF)) & ~64'h3;
      send(mk_write(addr, 1));
    end
  endtask

  task automatic test_segment();
    win_t w;
    logic [63:0] addr;
    int shift;
    for (int round = 0; round < 4; round++) begin
      shift = (round == 3) ? 40 : $urandom_range(12, 22);
      w.base = {32'h0000_0030, 32'h0};
      w.limit = w.base + (64'd1 << (shift + 5)) + 64'h3_FFFF;
      w.xlat = 64'h0000_0077_0000_0000;
      w.en = 1;
      w.tracked = 1;
      w.seg = 1;
      w.shift = shift;
      w.guest = GUEST_W'($urandom);
      for (int i = 0; i < NUM_SEG; i++) begin
        program_segment(i, {$urandom_range(0, 1) ? 32'h0 : 32'($urandom), 32'($urandom)},
                        $urandom_range(0, 3) != 0);
      end
      program_window(0, w);
      for (int k = 0; k < 80; k++) begin
        addr = w.base + (({$urandom, $urandom} % ((64'd1 << (shift + 5)) + 64'h4_0000)) & ~64'h3);
        if (k % 2) send(mk_write(addr, fit_dwords(addr, $urandom_range(1, 24))));
        else send(mk_read(addr, fit_dwords(addr, $urandom_range(1, 8))));
      end
    end
    // shift values outside 12..40 act as the nearest bound
    w.shift = 5;
    w.limit = w.base + (64'd1 << 17) - 1;
    program_window(0, w);
    w.shift = 12;
    history[$].win[0].shift = 12;
    for (int k = 0; k < 20; k++) begin
      addr = w.base + 64'($urandom_range(0, (1 << 17) - 4)) & ~64'h3;
      send(mk_write(addr, 1));
    end
  endtask

  task automatic test_rid();
    tlp_t t;
    win_t w;
    logic [63:0] addr;
    logic [31:0] valid;
    for (int i = 0; i < NUM_RID; i++) program_rid(i, 16'(16'h0100 + i * 3), 16'($urandom));
    // a duplicate source ID: the lower entry wins
    program_rid(20, 16'h0100 + 16'(4 * 3), 16'hDEAD);
    valid = $urandom;
    valid[4] = 1'b1;
    valid[20] = 1'b1;
    for (int pass = 0; pass < 3; pass++) begin
      program_rid_ctrl(valid, pass != 1);
      for (int k = 0; k < 120; k++) begin
        w = windows_at(cycle + 1, $urandom_range(0, NUM_WIN - 1));
        if (!w.en) continue;
        addr = rand_addr_in(w);
        t = (k % 3 == 0) ? mk_read(addr, 1) : mk_write(addr, fit_dwords(addr, 4));
        t.req_id = (k % 4 == 0) ? 16'($urandom) : 16'h0100 + 16'(3 * $urandom_range(0, 31));
        send(t);
      end
    end
    program_rid_ctrl('0, 0);
  endtask

  task automatic test_routing();
    tlp_t t;
    logic [63:0] addr;
    win_t w;
    w = windows_at(cycle + 1, 1);

    // register BAR accesses of every size and alignment
    for (int len = 1; len <= 3; len++) begin
      for (int a = 0; a < 4; a++) begin
        addr = REG_BAR + 64'h3000 + 64'(4 * a);
        t = mk_write(addr, len);
        t.first_be = 4'($urandom_range(1, 15));
        if (len == 2 && a % 2 == 0) t.last_be = 4'($urandom_range(1, 15));
        send(t);
        send(mk_read(addr, len));
      end
    end
    // the BAR is not decoded with memory space off
    cfg_own.mem_space_en = 1'b0;
    send(mk_write(REG_BAR + 64'h10, 1));
    send(mk_read(REG_BAR + 64'h10, 1));
    cfg_own.mem_space_en = 1'b1;

    // unsupported types, messages, completions and unknown types
    foreach (np_unsup_types[i]) begin
      t = mk_write(rand_addr_in(w), 1);
      t.ft = np_unsup_types[i];
      t.length = (t.ft[3:0] == 4'hE) ? 10'd2 : 10'd1;
      send(t);
    end
    foreach (other_types[i]) begin
      t = mk_write(rand_addr_in(w), $urandom_range(1, 30));
      t.ft = other_types[i];
      if (!t.ft[6]) t.length = 10'($urandom);
      send(t);
    end

    // header errors
    foreach (hdr_errors[i]) begin
      t = mk_write(rand_addr_in(w), 2);
      t.hdr_err = 1;
      t.hdr_err_type = hdr_errors[i];
      send(t);
      t = mk_read(rand_addr_in(w), 2);
      t.hdr_err = 1;
      t.hdr_err_type = hdr_errors[i];
      send(t);
    end

    // bad at eop, one beat and several
    for (int k = 0; k < 6; k++) begin
      addr = rand_addr_in(w) & ~64'hFFF;
      t = mk_write(addr, (k < 3) ? 4 : 60);
      t.bad = 1;
      send(t);
      t = mk_read(addr, 1);
      t.bad = 1;
      send(t);
      t = mk_write(REG_BAR + 64'h3008, 1);
      t.bad = 1;
      send(t);
    end

    // contained peer and cleared bus master enable, held while the TLPs pass
    wait_drain();
    peer_contained = 1'b1;
    send(mk_write(rand_addr_in(w), 2));
    send(mk_read(rand_addr_in(w), 2));
    send(mk_write(REG_BAR + 64'h3000, 1));
    wait_drain();
    peer_contained = 1'b0;
    cfg_peer.bus_master_en = 1'b0;
    send(mk_write(rand_addr_in(w), 2));
    send(mk_read(rand_addr_in(w), 2));
    send(mk_read(REG_BAR + 64'h3000, 2));
    send(mk_write(64'h10, 1));
    wait_drain();
    cfg_peer.bus_master_en = 1'b1;

    // zero byte enables are forwarded but not tracked
    t = mk_write(rand_addr_in(w), 1);
    t.first_be = 4'h0;
    send(t);
  endtask

  // a tagged request to a random enabled window, its key picked from the given entries
  function automatic tlp_t mk_tagged(bit read, logic [15:0] rid, logic [PASID_W-1:0] pasid);
    win_t w;
    logic [63:0] addr;
    tlp_t t;
    w = windows_at(cycle + 1, $urandom_range(0, NUM_WIN - 1));
    addr = rand_addr_in(w);
    t = read ? mk_read(addr, fit_dwords(addr, $urandom_range(1, 8))) :
        mk_write(addr, fit_dwords(addr, $urandom_range(1, 40)));
    t.req_id = rid;
    t.pfx_valid = 1;
    t.pfx = pasid_dword(pasid);
    t.track_vec = MAX_GUESTS'($urandom);
    return t;
  endfunction

  // PASID table: duplicates, misses, enable toggling and the prefix cases of other TLP kinds
  task automatic test_pasid();
    tlp_t t;
    win_t w;
    int at;
    logic [31:0] valid;
    logic [15:0] rids[4] = '{16'h0A00, 16'h0A01, 16'h1234, 16'hFFFF};
    logic [PASID_W-1:0] pasids[4] = '{20'h0, 20'h00001, 20'hABCDE, 20'hFFFFF};

    for (int i = 0; i < NUM_WIN; i++) begin
      w = windows_at(cycle + 1, i);
      w.tracked = 1;
      w.guest = GUEST_W'(i);
      program_window(i, w);
    end
    // every key of rids x pasids twice, the second copy with its own translation and guest
    for (int i = 0; i < NUM_PASID; i++) begin
      program_pasid(i, rids[(i / 4) % 4], pasids[i % 4], PASID_W'($urandom), GUEST_W'($urandom),
                    i % 2);
    end
    for (int pass = 0; pass < 4; pass++) begin
      valid = (pass == 3) ? 32'hFFFF_0000 : $urandom;
      program_pasid_ctrl(valid, pass != 1, at);
      for (int k = 0; k < 150; k++) begin
        t = mk_tagged(k % 3 == 0, rids[$urandom_range(0, 3)], pasids[$urandom_range(0, 3)]);
        if (k % 10 == 0) t.pfx_valid = 0;
        if (k % 17 == 0) t.pfx = {8'($urandom_range(0, 255)), t.pfx[23:0]};
        if (k % 13 == 0) t.req_id = 16'($urandom);
        send(t);
      end
    end

    // with the requester-ID table on as well, its miss ranks first
    program_rid(0, rids[0], 16'h7777);
    program_rid_ctrl(32'h1, 1);
    for (int k = 0; k < 40; k++) begin
      t = mk_tagged(k % 2, rids[$urandom_range(0, 1)], pasids[$urandom_range(0, 3)]);
      if (k % 4 == 0) t.pfx = pasid_dword(20'h55555);
      send(t);
    end
    program_rid_ctrl('0, 0);

    // other kinds with a PASID prefix and with another prefix
    w = windows_at(cycle + 1, 1);
    for (int bad = 0; bad < 2; bad++) begin
      logic [PFX_W-1:0] dword;
      dword = bad ? {8'h90, 24'($urandom)} : pasid_dword(20'h12345);
      t = mk_write(REG_BAR + 64'h3000, 1);
      t.pfx_valid = 1;
      t.pfx = dword;
      send(t);
      t = mk_read(REG_BAR + 64'h3008, 2);
      t.pfx_valid = 1;
      t.pfx = dword;
      send(t);
      foreach (np_unsup_types[i]) begin
        t = mk_write(rand_addr_in(w), 1);
        t.ft = np_unsup_types[i];
        t.length = (t.ft[3:0] == 4'hE) ? 10'd2 : 10'd1;
        t.pfx_valid = 1;
        t.pfx = dword;
        send(t);
      end
      foreach (other_types[i]) begin
        t = mk_write(rand_addr_in(w), $urandom_range(1, 30));
        t.ft = other_types[i];
        if (!t.ft[6]) t.length = 10'($urandom);
        t.pfx_valid = 1;
        t.pfx = dword;
        send(t);
      end
      foreach (hdr_errors[i]) begin
        t = mk_read(rand_addr_in(w), 2);
        t.hdr_err = 1;
        t.hdr_err_type = hdr_errors[i];
        t.pfx_valid = 1;
        t.pfx = dword;
        send(t);
      end
    end
    program_pasid_ctrl('0, 0, at);
  endtask

  // A table write applied in cycle W governs requests at the translation input from W + 2 on.
  // Single-beat reads run back to back while the enable, a valid bit and an entry change.
  task automatic test_pasid_edge();
    tlp_t t;
    int at;
    bit stop;
    for (int offset = 0; offset < 8; offset++) begin
      program_pasid(3, 16'h0300, 20'h00333, 20'h0AAAA, 3'd5);
      program_pasid(9, 16'h0300, 20'h00333, 20'h0BBBB, 3'd6);
      program_pasid_ctrl(32'h0000_0200, 0, at);
      wait_drain();
      stop = 0;
      fork
        begin
          repeat (offset) @(negedge clk);
          program_pasid_ctrl(32'h0000_0208, 1, at);
          repeat (offset % 3) @(negedge clk);
          program_pasid(9, 16'h0300, 20'h00333, 20'h0CCCC, 3'd7, offset % 2);
          program_pasid_ctrl(32'h0000_0200, 1, at);
          repeat (offset % 2) @(negedge clk);
          program_pasid_ctrl(32'h0000_0000, 1, at);
          repeat (2) @(negedge clk);
          stop = 1;
        end
        begin
          while (!stop) begin
            t = mk_tagged(offset < 4, 16'h0300, 20'h00333);
            t.length = 10'd1;
            t.last_be = 4'h0;
            send(t);
          end
        end
      join
      wait_drain();
    end
    program_pasid_ctrl('0, 0, at);
  endtask

  // Table writes at the boundary. A write applied in cycle W must be used by a probe whose
  // first beat is on the RX pins in W or later, and never by one there in W - 1 or earlier.
  function automatic bit same_outcome(expect_t a, expect_t b);
    return a.route == b.route && a.err == b.err && a.etype == b.etype &&
        a.new_hdr == b.new_hdr && a.pfx == b.pfx && a.guest == b.guest && a.track == b.track;
  endfunction

  // One write from channel ch in cycle W, and with two_writes a second one from the other
  // channel in W + 1. Reads of the register go in every cycle from W to W + 5 on the channel
  // that is free, and see each write from the cycle after it.
  task automatic edge_writes(int ch, logic [15:0] byte_addr, logic [63:0] wdata,
                             logic [7:0] strb, bit two_writes, logic [63:0] wdata2,
                             logic [7:0] strb2, output int at,
                             output logic [63:0] reads[6]);
    logic [12:0] qw_addr;
    int read_ch;
    qw_addr = byte_addr[15:3];
    read_ch = 1 - ch;
    @(negedge clk);
    at = cycle;
    csr_idle();
    csr.req[ch] = 1'b1;
    csr.write[ch] = 1'b1;
    csr.addr[ch] = qw_addr;
    csr.strb[ch] = strb;
    csr.wdata[ch] = wdata;
    csr.req[1-ch] = 1'b1;
    csr.addr[1-ch] = qw_addr;
    table_apply(byte_addr, wdata, strb, at);
    for (int k = 1; k <= 6; k++) begin
      @(negedge clk);
      reads[k-1] = csr.rdata[read_ch];
      csr_idle();
      if (k == 6) break;
      read_ch = k % 2;
      if (k == 1 && two_writes) begin
        csr.req[1-ch] = 1'b1;
        csr.write[1-ch] = 1'b1;
        csr.addr[1-ch] = qw_addr;
        csr.strb[1-ch] = strb2;
        csr.wdata[1-ch] = wdata2;
        table_apply(byte_addr, wdata2, strb2, at + 1);
        read_ch = ch;
      end
      csr.req[read_ch]  = 1'b1;
      csr.addr[read_ch] = qw_addr;
    end
  endtask

  // Probes go one per round at W - 2, W - 1, W and W + 1, and the bytes written are put back
  // between rounds.
  task automatic edge_case(string what, int ch, logic [15:0] byte_addr, logic [63:0] wdata,
                           logic [7:0] strb, tlp_t probe, bit two_writes = 0,
                           logic [63:0] wdata2 = '0, logic [7:0] strb2 = '0);
    logic [63:0] old_image;
    logic [63:0] mid_image;
    logic [63:0] new_image;
    logic [63:0] reads[6];
    int at;
    int restore_at;
    expect_t earlier;
    expect_t later;

    for (int offset = -2; offset <= 1; offset++) begin
      wait_drain();
      old_image = table_image(tables_now(), byte_addr);
      mid_image = table_image(table_merge(tables_now(), byte_addr, wdata, strb), byte_addr);
      fork
        edge_writes(ch, byte_addr, wdata, strb, two_writes, wdata2, strb2, at, reads);
        begin
          repeat (2 + offset) @(negedge clk);
          send(probe);
        end
      join
      new_image = table_image(tables_now(), byte_addr);
      check(last_sop_cycle == at + 2 + offset, $sformatf(
            "%s: probe at the translation input in %0d, planned %0d", what, last_sop_cycle,
            at + 2 + offset));

      // reads see the old value in W and each write from the cycle after it
      check(reads[0] == old_image, $sformatf(
            "%s: read in W got %h expected %h", what, reads[0], old_image));
      for (int k = 1; k < 6; k++) begin
        logic [63:0] want;
        want = (two_writes && k == 1) ? mid_image : new_image;
        check(reads[k] == want, $sformatf(
              "%s: read in W+%0d got %h expected %h", what, k, reads[k], want));
      end

      // the case must change the probe's outcome at W, and at W + 1 for a second write
      if (offset == -2) begin
        earlier = predict(probe, at + 1);
        later = predict(probe, at + 2);
        check(!same_outcome(earlier, later), $sformatf("%s: no change at W in the model", what));
        if (two_writes) begin
          earlier = predict(probe, at + 3);
          check(!same_outcome(earlier, later), $sformatf(
                "%s: no change at W+1 in the model", what));
        end
      end

      wait_drain();
      table_write(ch, byte_addr, old_image, strb | (two_writes ? strb2 : 8'h00), restore_at);
    end
    wait_drain();
  endtask

  function automatic tlp_t probe_read(logic [63:0] addr, logic [15:0] rid);
    tlp_t t;
    t = mk_read(addr, 1);
    t.req_id = rid;
    return t;
  endfunction

  // requester-ID entry, its valid bit and the table enable
  task automatic test_rid_boundary();
    tlp_t t;
    int at;
    logic [15:0] xctrl;
    xctrl = BLOCK + 16'h280;
    program_rid(4, 16'h0A04, 16'h5A04);
    program_rid(5, 16'h0A05, 16'h5A05);
    program_rid(6, 16'h0A06, 16'h5A06);
    program_rid_ctrl(32'h0000_0070, 1);
    t = probe_read(rand_addr_in(windows_at(cycle + 1, 1)), 16'h0A05);

    edge_case("RID entry rewritten", 0, BLOCK + 16'h214, {16'h6B05, 16'h0A05, 32'h0}, 8'hF0, t);
    edge_case("RID source ID rewritten", 1, BLOCK + 16'h214, {16'h0, 16'h0A07, 32'h0}, 8'h30,
              t);
    edge_case("RID source ID copied to a lower entry", 0, BLOCK + 16'h210,
              {32'h0, 16'h7C05, 16'h0A05}, 8'h0F, t, 1, {32'h0, 16'h7D05, 16'h0A05}, 8'h0C);
    edge_case("RID_VALID cleared", 1, xctrl, 64'h0000_0000_0000_0050, 8'h0F, t);
    table_write(0, xctrl, 64'h1_0000_0000, 8'hFF, at);
    edge_case("RID_VALID set", 0, xctrl, 64'h0000_0000_0000_0020, 8'h01, t);
    edge_case("XCTRL bit0 cleared", 1, xctrl, 64'h0000_0000_0000_0000, 8'hF0, t);
    table_write(1, xctrl, 64'h0000_0000_0000_0020, 8'hFF, at);
    edge_case("XCTRL bit0 set", 0, xctrl, 64'h0000_0001_0000_0000, 8'h10, t);
    program_rid_ctrl('0, 0);
  endtask

  // PASID entry fields, PASID_VALID and the table enable, seen by tracked writes
  task automatic test_pasid_boundary();
    tlp_t t;
    win_t w;
    int at;
    logic [15:0] entry;
    logic [15:0] xctrl;
    entry = PASID_BLOCK + 16'(16 * 3);
    xctrl = BLOCK + 16'h280;
    w = windows_at(cycle + 1, 1);
    w.tracked = 1;
    w.guest = 3'd2;
    program_window(1, w);
    program_pasid(3, 16'h0300, 20'h00333, 20'h0AAAA, 3'd5);
    program_pasid(9, 16'h0300, 20'h00334, 20'h0CCCC, 3'd1);
    program_pasid_ctrl(32'h0000_0208, 1, at);
    t = mk_write(rand_addr_in(windows_at(cycle + 1, 1)) & ~64'hFFF, 1);
    t.req_id = 16'h0300;
    t.pfx_valid = 1;
    t.pfx = pasid_dword(20'h00333);

    edge_case("PASID translation and guest rewritten", 0, entry + 16'h8,
              {32'h0, 5'h0, 3'd6, 4'h0, 20'h0BBBB}, 8'h0F, t);
    edge_case("PASID guest rewritten", 1, entry + 16'h8, {32'h0, 5'h0, 3'd7, 24'h0}, 8'h08, t);
    edge_case("PASID source rewritten", 1, entry, {32'h0, 12'h0, 20'h00335}, 8'h0F, t);
    edge_case("PASID requester ID rewritten", 0, entry, {16'h0, 16'h0301, 32'h0}, 8'h30, t);
    edge_case("PASID key moved to a lower entry", 1, entry, {32'h0, 12'h0, 20'h00334}, 8'h07, t,
              1, {32'h0, 12'h0, 20'h00333}, 8'h01);
    edge_case("PASID_VALID cleared", 0, BLOCK + 16'h288, 64'h0000_0200, 8'h0F, t);
    table_write(1, BLOCK + 16'h288, 64'h0000_0200, 8'h0F, at);
    edge_case("PASID_VALID set", 1, BLOCK + 16'h288, 64'h0000_0008, 8'h01, t);
    edge_case("XCTRL bit1 cleared", 0, xctrl, 64'h0, 8'h10, t);
    table_write(0, xctrl, 64'h0, 8'h10, at);
    edge_case("XCTRL bit1 set", 1, xctrl, 64'h2_0000_0000, 8'hF0, t);
    program_pasid_ctrl('0, 0, at);
  endtask

  // segment entry base and valid bit, window 0 in segment mode with 64 KiB segments
  task automatic test_segment_boundary();
    tlp_t t;
    win_t w;
    logic [15:0] entry;
    if (!SEGMENT_EN) begin
      fail("segment_boundary needs the segment table");
      return;
    end
    entry = BLOCK + 16'h100 + 16'(8 * 7);
    w = '{
        base: 64'h0000_0030_0000_0000,
        limit: 64'h0000_0030_001F_FFFF,
        xlat: 64'h0000_0077_0000_0000,
        en: 1,
        tracked: 0,
        seg: 1,
        shift: 16,
        guest: 0
    };
    program_window(0, w);
    program_segment(7, 64'h0000_0012_3456_0000, 1);
    program_segment(8, 64'h0000_0000_4400_0000, 1);
    t = probe_read(w.base + 64'h7_0A40, 16'h0B00);

    edge_case("segment base rewritten", 0, entry, 64'h0000_00AB_CDEF_0001, 8'hFF, t);
    edge_case("segment base low dword rewritten", 1, entry, 64'h0000_0000_5555_0001, 8'h0F, t);
    edge_case("segment base high dword rewritten", 0, entry, 64'h0000_0099_0000_0000, 8'hF0, t);
    edge_case("segment base byte rewritten", 1, entry, 64'h0000_0000_0077_0000, 8'h04, t);
    edge_case("segment entry made invalid", 0, entry, 64'h0, 8'h01, t);
    edge_case("segment low and high dwords in two cycles", 1, entry, 64'h0000_0000_6666_0001,
              8'h0F, t, 1, 64'h0000_0055_0000_0000, 8'hF0);
    edge_case("segment base byte written twice", 0, entry, 64'h0000_0000_0011_0000, 8'h04, t, 1,
              64'h0000_0000_2200_0000, 8'h08);
    program_segment(7, 64'h0000_0012_3456_0000, 0);
    edge_case("segment entry made valid", 1, entry, 64'h1, 8'h01, t);
  endtask

  // DROP_NP counts every read refused, whether dropped or answered with UR or CA, and
  // LOCAL_CPL every answer made here; the totals are written out below
  task automatic test_counters();
    tlp_t t;
    win_t w;
    int   drop_np_start;
    int   local_cpl_start;
    int   fwd_np_start;
    w = windows_at(cycle + 1, 1);
    wait_drain();
    drop_np_start = got_drop_np;
    local_cpl_start = got_local_cpl;
    fwd_np_start = got_fwd_np;

    // forwarded, then a window miss
    send(mk_read(rand_addr_in(w), 2));
    send(mk_read(64'h0000_0000_0000_1000, 1));

    // unsupported type
    t = mk_read(rand_addr_in(w), 1);
    t.ft = 8'h04;
    send(t);

    // register reads of a good and a bad size
    send(mk_read(REG_BAR + 64'h3000, 1));
    send(mk_read(REG_BAR + 64'h3000, 3));

    // oversize and malformed at the header
    t = mk_read(rand_addr_in(w), 2);
    t.hdr_err = 1;
    t.hdr_err_type = ERR_OVERSIZE;
    send(t);
    t = mk_read(rand_addr_in(w), 2);
    t.hdr_err = 1;
    t.hdr_err_type = ERR_MALFORMED;
    send(t);

    // peer contained, then its bus master enable clear
    wait_drain();
    peer_contained = 1'b1;
    send(mk_read(rand_addr_in(w), 1));
    wait_drain();
    peer_contained = 1'b0;
    cfg_peer.bus_master_en = 1'b0;
    send(mk_read(rand_addr_in(w), 1));
    wait_drain();
    cfg_peer.bus_master_en = 1'b1;

    check(got_drop_np - drop_np_start == 7, $sformatf(
          "drop_np counted %0d, expected 7", got_drop_np - drop_np_start));
    check(got_local_cpl - local_cpl_start == 7, $sformatf(
          "local_cpl counted %0d, expected 7", got_local_cpl - local_cpl_start));
    check(got_fwd_np - fwd_np_start == 1, $sformatf(
          "fwd_np counted %0d, expected 1", got_fwd_np - fwd_np_start));
  endtask

  // commits while traffic runs at full rate into the window being changed
  task automatic test_commit();
    win_t w;
    win_t old_w;
    tlp_t t;
    logic [63:0] addr;
    bit stop;
    stop  = 0;
    old_w = windows_at(cycle + 1, 1);
    fork
      begin
        for (int round = 0; round < 24; round++) begin
          w = old_w;
          w.xlat = {32'($urandom_range(0, 3)), $urandom} & ~64'hFFF;
          w.base = (round % 2) ? old_w.base : old_w.base + 64'h0000_0100_0000_0000;
          w.limit = w.base + 64'h00FF_FFFF;
          w.tracked = $urandom_range(0, 1);
          program_window(1, w, round % 2);
          repeat ($urandom_range(0, 5)) @(negedge clk);
        end
        stop = 1;
      end
      begin
        while (!stop) begin
          w = windows_at(cycle + 1, 1);
          addr = ($urandom_range(0, 1) ? old_w.base : old_w.base + 64'h0000_0100_0000_0000) +
              64'($urandom_range(0, 32'h00FF_FFFC) & ~32'h3);
          if ($urandom_range(0, 3) == 0) t = mk_read(addr, 1);
          else t = mk_write(addr, fit_dwords(addr, $urandom_range(1, 20)));
          t.parity = 1'($urandom);
          send(t);
        end
      end
    join
  endtask

  task automatic test_track();
    win_t w;
    tlp_t t;
    logic [63:0] addr;
    for (int i = 0; i < NUM_WIN; i++) begin
      w = windows_at(cycle + 1, i);
      w.tracked = (i % 2 == 0);
      program_window(i, w);
    end
    for (int k = 0; k < 300; k++) begin
      w = windows_at(cycle + 1, $urandom_range(0, NUM_WIN - 1));
      addr = rand_addr_in(w);
      t = mk_write(addr, fit_dwords(addr, $urandom_range(1, 80)));
      t.bad = ($urandom_range(0, 7) == 0);
      if ($urandom_range(0, 9) == 0) t.first_be = 4'h0;
      if (t.length == 1 && t.first_be == 0) t.last_be = 0;
      send(t);
      if ($urandom_range(0, 3) == 0) @(negedge clk);
    end
  endtask

  task automatic test_random();
    win_t w;
    tlp_t t;
    logic [63:0] addr;
    int pick;
    for (int k = 0; k < 1500; k++) begin
      pick = $urandom_range(0, 99);
      if (pick < 2) begin
        w = rand_window($urandom_range(0, NUM_WIN - 1));
        program_window($urandom_range(1, NUM_WIN - 1), w, $urandom_range(0, 1));
        continue;
      end
      w = windows_at(cycle + 1, $urandom_range(0, NUM_WIN - 1));
      addr = (pick < 90) ? rand_addr_in(w) : {$urandom, $urandom} & ~64'h3;
      if (pick < 95 && pick >= 90) addr = REG_BAR + 64'($urandom_range(0, 16'hFFFC));
      if (pick % 3 == 0) t = mk_read(addr, fit_dwords(addr, $urandom_range(1, 64)));
      else t = mk_write(addr, fit_dwords(addr, $urandom_range(1, 128)));
      t.bad = ($urandom_range(0, 15) == 0);
      t.hdr_err = ($urandom_range(0, 15) == 0);
      t.hdr_err_type = hdr_errors[$urandom_range(0, hdr_errors.size()-1)];
      if ($urandom_range(0, 3) == 0) begin
        t.pfx_valid = 1;
        t.pfx = pasid_dword(20'($urandom_range(0, 3)));
        t.req_id = 16'($urandom_range(16'h0A00, 16'h0A03));
        if ($urandom_range(0, 20) == 0) t.pfx[31:24] = 8'($urandom);
        t.track_vec = MAX_GUESTS'($urandom);
      end
      if ($urandom_range(0, 40) == 0) begin
        wait_drain();
        peer_contained = $urandom_range(0, 1);
        cfg_peer.bus_master_en = $urandom_range(0, 1);
        send(t);
        wait_drain();
        peer_contained = 1'b0;
        cfg_peer.bus_master_en = 1'b1;
      end else begin
        send(t);
      end
    end
  endtask

  // register accesses of both channels, one cycle at a time
  typedef struct {
    bit req;
    bit write;
    logic [15:0] addr;
    logic [63:0] wdata;
    logic [7:0] strb;
  } access_t;

  int reset_release = 0;

  function automatic access_t rd(logic [15:0] byte_addr);
    return '{req: 1'b1, write: 1'b0, addr: byte_addr, wdata: '0, strb: '0};
  endfunction

  function automatic access_t wr(logic [15:0] byte_addr, logic [63:0] wdata,
                                 logic [7:0] strb = 8'hFF);
    return '{req: 1'b1, write: 1'b1, addr: byte_addr, wdata: wdata, strb: strb};
  endfunction

  function automatic logic [15:0] wreg(int w, int pair);
    return BLOCK + 16'(32 * w + 8 * pair);
  endfunction

  function automatic void drive(int ch, access_t access);
    csr.req[ch]   = access.req;
    csr.write[ch] = access.write;
    csr.addr[ch]  = access.addr[15:3];
    csr.strb[ch]  = access.strb;
    csr.wdata[ch] = access.wdata;
  endfunction

  // a register as software reads it in cycle at, with WSTATUS above CTRL
  function automatic logic [63:0] reg_image(logic [15:0] byte_addr, int at);
    win_t v;
    int w;
    if (byte_addr < BLOCK || byte_addr >= BLOCK + 16'h100) begin
      return table_image(tables_now(), byte_addr);
    end
    w = (byte_addr - BLOCK) / 32;
    v = shadow_model[w];
    case ((byte_addr - BLOCK) % 32 / 8)
      0: return v.base;
      1: return v.limit;
      2: return v.xlat;
      default: begin
        return {31'h0, commit_busy(w, at), ctrl_word(
                v.en, v.tracked, v.seg, (SEGMENT_EN && w == 0) ? v.shift : 0, v.guest)};
      end
    endcase
  endfunction

  // The model has no held writes, so the tests write a window only while it has no commit in
  // progress.
  function automatic void model_write(logic [15:0] byte_addr, logic [63:0] wdata,
                                      logic [7:0] strb, int at);
    logic [63:0] value;
    int w;
    if (byte_addr < BLOCK || byte_addr >= BLOCK + 16'h100) begin
      table_apply(byte_addr, wdata, strb, at);
      return;
    end
    w = (byte_addr - BLOCK) / 32;
    value = reg_image(byte_addr, at);
    for (int b = 0; b < 8; b++) if (strb[b]) value[8*b+:8] = wdata[8*b+:8];
    case ((byte_addr - BLOCK) % 32 / 8)
      0: shadow_model[w].base = {value[63:12], 12'h0};
      1: shadow_model[w].limit = {value[63:12], 12'hFFF};
      2: shadow_model[w].xlat = {value[63:12], 12'h0};
      default: begin
        if (strb[3:0] != 4'h0) begin
          shadow_model[w].en = value[0];
          shadow_model[w].tracked = value[1] && TRACK_EN;
          shadow_model[w].seg = value[2] && SEGMENT_EN && w == 0;
          shadow_model[w].shift = int'(value[13:8]);
          shadow_model[w].guest = TRACK_EN ? value[18:16] : '0;
          model_commit(w, at);
        end
      end
    endcase
  endfunction

  // Called at a negedge. Each read is checked against the model before the cycle's writes.
  task automatic csr_cycle(access_t host, access_t chassis);
    access_t access[NUM_SIDES];
    logic [63:0] expect_value[NUM_SIDES];
    access[SIDE_H] = host;
    access[SIDE_C] = chassis;
    csr_idle();
    for (int ch = 0; ch < NUM_SIDES; ch++) begin
      drive(ch, access[ch]);
      expect_value[ch] = reg_image(access[ch].addr, cycle);
    end
    for (int ch = 0; ch < NUM_SIDES; ch++) begin
      if (access[ch].req && access[ch].write) begin
        model_write(access[ch].addr, access[ch].wdata, access[ch].strb, cycle);
      end
    end

    @(negedge clk);
    csr_idle();
    for (int ch = 0; ch < NUM_SIDES; ch++) begin
      if (access[ch].req && !access[ch].write) begin
        check(csr.rdata[ch] == expect_value[ch], $sformatf(
              "cycle %0d after reset, channel %0d read of %h got %h expected %h",
              cycle - 1 - reset_release, ch, access[ch].addr, csr.rdata[ch], expect_value[ch]));
      end
    end
  endtask

  // Called at a negedge with no TLP in flight. Reset is sampled low for four cycles, and the
  // caller releases it at the next negedge, together with its first accesses.
  task automatic assert_reset();
    rst_n = 1'b0;
    csr_idle();
    ing_idle();
    model_reset();
    repeat (3) @(negedge clk);
    reset_release = cycle + 1;
  endtask

  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // TLPs from the first cycle after reset on, every second cycle
  task automatic reset_traffic(tlp_t tlps[]);
    foreach (tlps[i]) begin
      send(tlps[i]);
      check(last_sop_cycle == reset_release + 2 * i, $sformatf(
            "TLP %0d after reset sent in cycle %0d", i, last_sop_cycle - reset_release));
    end
  endtask

  // Reset while a commit of window 3 travels and a write to it is held. Every WSTATUS must
  // read 0 from the first cycle on, and the held write and the tables must be gone.
  task automatic reset_in_commit();
    win_t old_windows[NUM_WIN];
    logic [15:0] source;
    tlp_t tlps[];
    int at;

    wait_drain();
    source = 16'($urandom);
    program_rid(0, source, 16'($urandom));
    program_rid_ctrl(32'h1, 1'b1);
    foreach (old_windows[w]) old_windows[w] = windows_at(cycle + 1, w);
    csr_write(1, wreg(3, 3), {32'h0, ctrl_word(1, 0, 0, 12)}, 8'h0F, at);
    drive(SIDE_H, wr(wreg(3, 2), {$urandom, $urandom}));
    @(negedge clk);

    assert_reset();
    tlps = new[2];
    tlps[0] = mk_write(old_windows[3].base + 64'h40, 1);
    tlps[0].req_id = source;
    tlps[1] = mk_read(old_windows[1].base + 64'h100, 1);
    fork
      reset_traffic(tlps);
      begin
        release_reset();
        for (int w = 0; w < NUM_WIN / 2; w++) csr_cycle(rd(wreg(w, 3)), rd(wreg(w + 4, 3)));
        csr_cycle(rd(wreg(3, 2)), rd(wreg(3, 0)));
        csr_cycle(rd(wreg(3, 1)), rd(BLOCK + 16'h280));
        csr_cycle(rd(BLOCK + 16'h200), rd(wreg(3, 3)));
      end
    join
  endtask

  // Shadow writes in the first cycle after reset are applied at once.
  task automatic reset_shadow_write();
    logic [63:0] xlat;
    logic [63:0] base;
    tlp_t tlps[];

    wait_drain();
    xlat = {$urandom, $urandom};
    base = {$urandom, $urandom};
    assert_reset();
    tlps = new[2];
    tlps[0] = mk_write(REG_BAR + 64'h10, 1);
    tlps[1] = mk_read(REG_BAR + 64'h20, 2);
    fork
      reset_traffic(tlps);
      begin
        release_reset();
        csr_cycle(wr(wreg(2, 2), xlat), wr(wreg(5, 0), base));
        csr_cycle(rd(wreg(5, 0)), rd(wreg(2, 2)));
        csr_cycle(rd(wreg(2, 3)), rd(wreg(5, 3)));
        csr_cycle(wr(wreg(6, 1), 64'h0000_0001_2345_6000, 8'h0F), rd(wreg(6, 3)));
        csr_cycle(rd(wreg(6, 1)), rd(wreg(6, 1)));
      end
    join
  endtask

  // Window 1 written and committed in the first cycles after reset. Its CTRL write is applied
  // in W = 2, so TLPs up to W translate with the reset window and those from W + 2 with the
  // new one.
  task automatic reset_commit();
    win_t v;
    tlp_t tlps[];

    wait_drain();
    v = rand_window(1);
    assert_reset();
    tlps = new[4];
    tlps[0] = mk_write(rand_addr_in(v), 1);
    tlps[1] = mk_read(rand_addr_in(v), 1);
    tlps[2] = mk_write(v.base, 4);
    tlps[3] = mk_read(rand_addr_in(v), 1);
    fork
      reset_traffic(tlps);
      begin
        release_reset();
        csr_cycle(wr(wreg(1, 0), v.base), wr(wreg(1, 1), v.limit));
        csr_cycle(wr(wreg(1, 2), v.xlat), rd(wreg(1, 0)));
        csr_cycle(rd(wreg(1, 1)), wr(wreg(1, 3), {
                  32'h0, ctrl_word(v.en, v.tracked, 0, v.shift, v.guest)}, 8'h0F));
        csr_cycle(rd(wreg(1, 3)), rd(wreg(1, 2)));
        for (int k = 0; k < 5; k++) csr_cycle(rd(wreg(1, 3)), rd(wreg((k + 2) % NUM_WIN, 3)));
      end
    join
  endtask

  task automatic test_reset();
    reset_in_commit();
    reset_shadow_write();
    reset_commit();
  endtask

  // One-cycle resets, each in a cycle in which a first FP half with a PASID prefix is at the
  // route stage. The reset drops it, and traffic after the reset must translate normally.
  logic [LANES-1:0] route_pfx_sop;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_route_peek
    assign route_pfx_sop[lane] = dut.g_lane[lane].st4_valid && dut.g_lane[lane].st4.sop &&
        dut.g_lane[lane].st4.pfx_valid;
  end

  task automatic forget_expectations();
    fp_expect.delete();
    sop_expect.delete();
    desc_expect.delete();
    desc_drop_expect.delete();
    desc_info.delete();
    busy_in.delete();
  endtask

  function automatic tlp_t mk_short_pfx_write();
    win_t w;
    logic [63:0] addr;
    tlp_t t;
    w = windows_at(cycle + 1, $urandom_range(0, NUM_WIN - 1));
    addr = rand_addr_in(w);
    t = mk_write(addr, fit_dwords(addr, $urandom_range(1, 12)));
    t.pfx_valid = 1;
    t.pfx = pasid_dword(PASID_W'($urandom));
    return t;
  endfunction

  task automatic test_reset_pfx();
    int hits[LANES];
    int waited;
    foreach (hits[lane]) hits[lane] = 0;
    for (int round = 0; round < 8; round++) begin
      // two short writes back to back, which share a beat in the x16 build
      send(mk_short_pfx_write());
      send(mk_short_pfx_write());
      waited = 0;
      while (route_pfx_sop == '0 && waited < 4 * LATENCY) begin
        @(negedge clk);
        waited++;
      end
      check(route_pfx_sop != '0, "no prefixed first half reached the route stage");
      foreach (hits[lane]) hits[lane] += int'(route_pfx_sop[lane]);

      // reset sampled low at exactly one edge
      rst_n = 1'b0;
      forget_expectations();
      model_reset();
      @(negedge clk);
      rst_n = 1'b1;
      forget_expectations();
      exp_p_hdr = 0;
      exp_p_data = 0;
      exp_np_hdr = 0;
      exp_np_data = 0;
      got_p_hdr = 0;
      got_p_data = 0;
      got_np_hdr = 0;
      got_np_data = 0;

      setup_defaults();
      for (int k = 0; k < 6; k++) send(mk_short_pfx_write());
      wait_drain();
    end
    foreach (hits[lane]) begin
      $display("one-cycle resets with a prefixed first half at the route, lane %0d: %0d", lane,
               hits[lane]);
      require(hits[lane], 1, $sformatf("one-cycle resets with lane %0d", lane));
    end
  endtask

  // x16 build: tests of two TLPs per beat

  // A single-half request of a random kind into window w or its segment table
  function automatic tlp_t mk_small(logic [63:0] addr, bit read);
    tlp_t t;
    t = read ? mk_read(addr, fit_dwords(addr, $urandom_range(1, 4))) :
        mk_write(addr, fit_dwords(addr, $urandom_range(1, 12)));
    return t;
  endfunction

  function automatic void require(int count, int least, string what);
    check(count >= least, $sformatf("%s: %0d, need at least %0d", what, count, least));
  endfunction

  // Two lookups in every beat, against the windows, the segment table, the requester-ID table
  // and the PASID table at once
  task automatic test_x16_tables();
    win_t w;
    tlp_t t;
    logic [63:0] addr;
    int at;
    logic [15:0] rids[8];
    logic [PASID_W-1:0] pasids[4] = '{20'h0, 20'h00007, 20'h5A5A5, 20'hFFFFF};
    if (LANES < 2) begin
      fail("x16_tables needs the x16 build");
      return;
    end

    w = '{
        base: 64'h0000_0030_0000_0000,
        limit: 64'h0000_0030_001F_FFFF,
        xlat: 64'h0000_0077_0000_0000,
        en: 1,
        tracked: 1,
        seg: 1,
        shift: 16,
        guest: 3'd2
    };
    for (int i = 0; i < NUM_SEG; i++) begin
      program_segment(i, {$urandom_range(0, 1) ? 32'h0 : 32'($urandom), 32'($urandom)},
                      $urandom_range(0, 5) != 0);
    end
    program_window(0, w);
    for (int i = 0; i < NUM_RID; i++) program_rid(i, 16'h0100 + 16'(i), 16'($urandom));
    program_rid_ctrl(32'hFFFF_FF7F, 1);
    foreach (rids[i]) rids[i] = 16'h0100 + 16'(i);
    for (int i = 0; i < NUM_PASID; i++) begin
      program_pasid(i, rids[i%8], pasids[i/8], PASID_W'($urandom), GUEST_W'($urandom), i % 2);
    end
    program_pasid_ctrl(32'hEFFF_FFFF, 1, at);
    wait_drain();

    idle_halves = 0;
    for (int k = 0; k < 1600; k++) begin
      int pick;
      pick = $urandom_range(0, 9);
      if (pick < 4) addr = w.base + (64'($urandom_range(0, 32'h001F_FFFF)) & ~64'h3);
      else if (pick < 8) addr = rand_addr_in(windows_at(cycle + 1, $urandom_range(1, NUM_WIN - 1)));
      else if (pick == 8) addr = {$urandom, $urandom} & ~64'h3;
      else addr = REG_BAR + 64'($urandom_range(0, 16'hFFF8) & ~32'h3);
      t = mk_small(addr, $urandom_range(0, 2) == 0);
      if ($urandom_range(0, 7) == 0 && !t.ft[6] == 0) begin
        t.length = 10'(fit_dwords(addr, $urandom_range(13, 40)));
        if (t.length > 1) t.last_be = 4'hF;
      end
      t.req_id = ($urandom_range(0, 9) == 0) ? 16'($urandom) : rids[$urandom_range(0, 7)];
      if ($urandom_range(0, 1)) begin
        t.pfx_valid = 1;
        t.pfx = pasid_dword(($urandom_range(0, 9) == 0) ? 20'($urandom) :
                                                          pasids[$urandom_range(0, 3)]);
      end
      t.track_vec = MAX_GUESTS'($urandom);
      send(t);
    end
    wait_drain();
    idle_halves = 2;
    program_rid_ctrl('0, 0);
    program_pasid_ctrl('0, 0, at);

    require(pair_window, 200, "beats with two translated TLPs");
    require(pair_seg, 20, "beats with two segment lookups that hit");
    require(pair_rid, 100, "beats with two requester-ID hits");
    require(pair_pasid, 40, "beats with two PASID hits");
  endtask

  // shadow registers of window w from channel ch, without the commit
  task automatic write_shadow(int w, win_t value, int ch);
    int at;
    csr_write(ch, BLOCK + 16'(32 * w), value.base, 8'hFF, at);
    csr_write(ch, BLOCK + 16'(32 * w + 8), value.limit, 8'hFF, at);
    csr_write(ch, BLOCK + 16'(32 * w + 16), value.xlat, 8'hFF, at);
  endtask

  // A commit of window 1 applied in cycle W, and writes through the window in the beats around
  // it: a single-half TLP in the low half, a two-half write from the high half into the next
  // beat, and a single-half TLP behind it. The commit reaches the translation input in W + 2.
  task automatic test_x16_commit();
    win_t w;
    win_t old_w;
    int at;
    int first_sop;
    int last_sop;
    int offset;
    logic [63:0] addr;
    tlp_t t;
    if (LANES < 2) begin
      fail("x16_commit needs the x16 build");
      return;
    end
    idle_halves = 0;
    for (int round = 0; round < 24; round++) begin
      offset = round % 4;
      old_w = windows_at(cycle + 1, 1);
      w = old_w;
      w.xlat = {32'($urandom_range(0, 3)), $urandom} & ~64'hFFF;
      w.tracked = !old_w.tracked;
      w.guest = GUEST_W'($urandom);
      w.en = (round % 6 != 5);
      write_shadow(1, w, round % 2);
      wait_drain();

      fork
        begin
          @(negedge clk);
          at = cycle;
          csr_idle();
          csr.req[(round%2)*LANES] = 1'b1;
          csr.write[(round%2)*LANES] = 1'b1;
          csr.addr[(round%2)*LANES] = 13'((BLOCK + 16'(32 + 24)) >> 3);
          csr.strb[(round%2)*LANES] = 8'h0F;
          csr.wdata[(round%2)*LANES] = {32'h0, ctrl_word(w.en, w.tracked, 0, 12, w.guest)};
          shadow_model[1] = w;
          model_commit(1, at);
          @(negedge clk);
          csr_idle();
        end
        begin
          repeat (offset) @(negedge clk);
          // the first TLP must take the low half of a new beat
          slot_lane = LANES;
          addr = rand_addr_in(old_w);
          send(mk_small(addr, round % 3 == 0));
          first_sop = last_sop_cycle;
          addr = rand_addr_in(old_w) & ~64'hFFF;
          t = mk_write(addr, 20);
          send(t);
          addr = rand_addr_in(old_w);
          send(mk_small(addr, round % 3 == 1));
          last_sop = last_sop_cycle;
        end
      join
      check(first_sop == at + offset && last_sop == at + offset + 1, $sformatf(
            "round %0d: TLPs at the translation input in %0d and %0d, commit applied in %0d",
            round, first_sop, last_sop, at));
      wait_drain();
    end
    idle_halves = 2;
  endtask

  // Register accesses two per beat, alone and beside memory requests
  task automatic test_x16_regs();
    tlp_t t;
    logic [63:0] addr;
    if (LANES < 2) begin
      fail("x16_regs needs the x16 build");
      return;
    end
    idle_halves = 0;
    for (int k = 0; k < 800; k++) begin
      addr = REG_BAR + 64'($urandom_range(0, 16'hFFF8) & ~32'h3);
      if ($urandom_range(0, 4) == 0) t = mk_small(rand_addr_in(windows_at(cycle + 1, 2)), 0);
      else if ($urandom_range(0, 2) == 0) t = mk_read(addr, $urandom_range(1, 3));
      else t = mk_write(addr, $urandom_range(1, 2));
      if (t.ft[6] && t.length == 1) t.first_be = 4'($urandom_range(1, 15));
      if ($urandom_range(0, 15) == 0) t.bad = 1;
      send(t);
    end
    wait_drain();
    idle_halves = 2;
    require(pair_regs, 80, "cycles with a register access in both lanes");
  endtask

  // Tracked writes of one half, two per beat, so that two descriptors leave in one cycle
  task automatic test_x16_desc();
    win_t w;
    tlp_t t;
    logic [63:0] addr;
    if (LANES < 2) begin
      fail("x16_desc needs the x16 build");
      return;
    end
    for (int i = 0; i < NUM_WIN; i++) begin
      w = windows_at(cycle + 1, i);
      w.tracked = (i != 3);
      w.guest = GUEST_W'($urandom);
      program_window(i, w);
    end
    idle_halves = 0;
    for (int k = 0; k < 600; k++) begin
      w = windows_at(cycle + 1, $urandom_range(0, NUM_WIN - 1));
      addr = rand_addr_in(w);
      t = mk_write(addr, fit_dwords(addr, ($urandom_range(0, 5) == 0) ? $urandom_range(13, 60) :
                                                                       $urandom_range(1, 12)));
      t.bad = ($urandom_range(0, 9) == 0);
      if ($urandom_range(0, 11) == 0) t.first_be = 4'h0;
      if (t.length == 1 && t.first_be == 0) t.last_be = 0;
      send(t);
      if ($urandom_range(0, 20) == 0) idle_halves = 1 - idle_halves;
    end
    wait_drain();
    idle_halves = 2;
    require(pair_desc, 100, "cycles with a descriptor in both lanes");
  endtask

  // Four register channels in one cycle, applied in channel order. The bench keeps its own
  // copy of the window registers with held writes, so that any mix of writes, commits and
  // reads can meet in one cycle.
  logic [31:0] xs_shadow[NUM_WIN][7];
  logic [31:0] xs_pending[NUM_WIN][7];
  bit xs_dirty[NUM_WIN][7];
  bit xs_pend_commit[NUM_WIN];
  int xs_last_go[NUM_WIN];

  function automatic logic [31:0] xs_mask(int w, int r);
    logic [31:0] mask;
    case (r)
      0, 2, 4: mask = 32'hFFFF_F000;
      6: begin
        mask = 32'h0000_0001;
        if (TRACK_EN) mask |= 32'h0007_0002;
        if (SEGMENT_EN && w == 0) mask |= 32'h0000_3F04;
      end
      default: mask = '1;
    endcase
    return mask;
  endfunction

  function automatic logic [31:0] merge_dw(logic [31:0] old, logic [31:0] data,
                                           logic [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function automatic win_t xs_window(int w);
    win_t v;
    v.base = {xs_shadow[w][1], xs_shadow[w][0][31:12], 12'h0};
    v.limit = {xs_shadow[w][3], xs_shadow[w][2][31:12], 12'hFFF};
    v.xlat = {xs_shadow[w][5], xs_shadow[w][4][31:12], 12'h0};
    v.en = xs_shadow[w][6][0];
    v.tracked = xs_shadow[w][6][1];
    v.seg = xs_shadow[w][6][2];
    v.shift = int'(xs_shadow[w][6][13:8]);
    v.guest = xs_shadow[w][6][18:16];
    return v;
  endfunction

  function automatic void xs_reset();
    foreach (xs_shadow[w]) begin
      for (int r = 0; r < 7; r++) begin
        xs_shadow[w][r] = '0;
        xs_pending[w][r] = '0;
        xs_dirty[w][r] = 0;
      end
      xs_pend_commit[w] = 0;
      xs_last_go[w] = -COMMIT_STAGES - 1;
    end
  endfunction

  // One cycle of accesses on all channels, at a negedge; reads are checked a cycle later.
  task automatic xs_cycle(access_t access[]);
    int c;
    bit in_flight[NUM_WIN];
    bit seen[NUM_WIN];
    bit go[NUM_WIN];
    logic [31:0] visible[NUM_WIN][7];
    logic [63:0] want[];
    want = new[access.size()];
    c = cycle;
    csr_idle();
    foreach (access[ch]) begin
      csr.req[ch]   = access[ch].req;
      csr.write[ch] = access[ch].write;
      csr.addr[ch]  = access[ch].addr[15:3];
      csr.strb[ch]  = access[ch].strb;
      csr.wdata[ch] = access[ch].wdata;
    end

    // held writes move to the shadow, and a held commit goes, once the last commit has passed
    foreach (xs_shadow[w]) begin
      bit any_dirty;
      in_flight[w] = c > xs_last_go[w] && c <= xs_last_go[w] + COMMIT_STAGES;
      seen[w] = in_flight[w] || xs_pend_commit[w];
      go[w] = 0;
      any_dirty = 0;
      for (int r = 0; r < 7; r++) begin
        visible[w][r] = xs_shadow[w][r];
        any_dirty |= xs_dirty[w][r];
      end
      if (!in_flight[w] && (any_dirty || xs_pend_commit[w])) begin
        for (int r = 0; r < 7; r++) begin
          if (xs_dirty[w][r]) xs_shadow[w][r] = xs_pending[w][r];
          xs_dirty[w][r] = 0;
        end
        go[w] = xs_pend_commit[w];
        xs_pend_commit[w] = 0;
      end
    end

    foreach (access[ch]) begin
      access_t a;
      a = access[ch];
      want[ch] = '0;
      if (!a.req) continue;
      if (a.addr >= BLOCK && a.addr < BLOCK + 16'h100) begin
        int w;
        int pair;
        w = (a.addr - BLOCK) / 32;
        pair = (a.addr - BLOCK) % 32 / 8;
        if (!a.write) begin
          if (pair == 3) want[ch] = {31'h0, seen[w], visible[w][6]};
          else want[ch] = {visible[w][2*pair+1], visible[w][2*pair] | (pair == 1 ? 32'hFFF : 32'h0)};
        end else begin
          for (int d = 0; d < 2; d++) begin
            int r;
            logic [3:0] strb;
            r = 2 * pair + d;
            strb = a.strb[4*d+:4];
            if (r > 6 || strb == 4'h0) continue;
            if (!seen[w]) begin
              xs_shadow[w][r] = xs_mask(w, r) & merge_dw(xs_shadow[w][r], a.wdata[32*d+:32], strb);
              visible[w][r] = xs_mask(w, r) & merge_dw(visible[w][r], a.wdata[32*d+:32], strb);
            end else begin
              xs_pending[w][r] = xs_mask(w, r) & merge_dw(
                  xs_dirty[w][r] ? xs_pending[w][r] : xs_shadow[w][r], a.wdata[32*d+:32], strb);
              xs_dirty[w][r] = 1;
            end
            if (r == 6) begin
              if (!seen[w]) go[w] = 1;
              else xs_pend_commit[w] = 1;
              seen[w] = 1;
            end
          end
        end
      end else if (!a.write) begin
        want[ch] = table_image(tables_now(), a.addr);
      end else begin
        table_apply(a.addr, a.wdata, a.strb, c);
      end
    end

    // a commit loads the shadow as this cycle leaves it
    foreach (go[w]) begin
      if (go[w]) begin
        commit_t next;
        next.from_cycle = c + 2;
        for (int i = 0; i < NUM_WIN; i++)
          next.win[i] = (history.size() > 0) ? history[$].win[i] : reset_window();
        next.win[w] = xs_window(w);
        history.push_back(next);
        xs_last_go[w] = c;
      end
    end

    @(negedge clk);
    csr_idle();
    foreach (access[ch]) begin
      if (access[ch].req && !access[ch].write) begin
        check(csr.rdata[ch] == want[ch], $sformatf(
              "channel %0d read of %h in cycle %0d got %h expected %h", ch, access[ch].addr, c,
              csr.rdata[ch], want[ch]));
      end
    end
  endtask

  function automatic access_t idle_access();
    return '{req: 1'b0, write: 1'b0, addr: '0, wdata: '0, strb: '0};
  endfunction

  function automatic logic [63:0] rand_ctrl(int w);
    return {$urandom, 13'h0, 3'($urandom), 2'h0, 6'($urandom_range(12, 22)), 5'h0,
            3'($urandom)};
  endfunction

  // a random register of windows 0 to 2, the tables or the space around them
  function automatic access_t rand_access();
    access_t a;
    int pick;
    logic [15:0] addr;
    pick = $urandom_range(0, 99);
    if (pick < 50) addr = BLOCK + 16'(32 * $urandom_range(0, 2) + 8 * $urandom_range(0, 3));
    else if (pick < 60) addr = BLOCK + 16'h100 + 16'(8 * $urandom_range(0, 3));
    else if (pick < 70) addr = BLOCK + 16'h200 + 16'(8 * $urandom_range(0, 2));
    else if (pick < 78) addr = BLOCK + 16'h280 + 16'(8 * $urandom_range(0, 1));
    else if (pick < 92) addr = PASID_BLOCK + 16'(8 * $urandom_range(0, 5));
    else addr = csr_unmapped[$urandom_range(0, csr_unmapped.size() - 1)];
    a.req = 1;
    a.write = $urandom_range(0, 1);
    a.addr = addr;
    a.strb = ($urandom_range(0, 2) == 0) ? 8'($urandom) : 8'hFF;
    a.wdata = {$urandom, $urandom};
    if (addr >= BLOCK && addr < BLOCK + 16'h100 && (addr - BLOCK) % 32 == 24) begin
      a.wdata = rand_ctrl(0);
    end
    if (addr == BLOCK + 16'h280) a.wdata[31:0] = a.wdata[31:0] | 32'h0000_00FF;
    return a;
  endfunction

  function automatic access_t ctrl_write(int w, bit en);
    return wr(wreg(w, 3), {32'h0, ctrl_word(en, 1'($urandom), 1'($urandom), 16, 3'($urandom))},
              8'h0F);
  endfunction

  task automatic test_x16_csr();
    access_t a[];
    win_t w;
    tlp_t t;
    logic [63:0] addr;
    if (LANES < 2) begin
      fail("x16_csr needs the x16 build");
      return;
    end
    a = new[NUM_SIDES * LANES];
    xs_reset();
    for (int w = 0; w < NUM_WIN; w++) begin
      for (int r = 0; r < 7; r++) xs_shadow[w][r] = '0;
    end

    // a shadow write below a commit of the same window goes with it
    foreach (a[ch]) a[ch] = idle_access();
    a[0] = wr(wreg(0, 0), 64'h0000_0012_3450_0000);
    a[1] = wr(wreg(0, 1), 64'h0000_0012_3480_0000);
    a[2] = ctrl_write(0, 1);
    a[3] = rd(wreg(0, 0));
    xs_cycle(a);
    // two commits of one window in a cycle: the second waits for the first
    foreach (a[ch]) a[ch] = idle_access();
    a[1] = wr(wreg(1, 2), 64'h0000_00AA_0000_0000);
    a[2] = ctrl_write(1, 1);
    a[3] = ctrl_write(1, 0);
    a[0] = rd(wreg(1, 3));
    xs_cycle(a);
    foreach (a[ch]) a[ch] = idle_access();
    a[0] = rd(wreg(1, 3));
    a[1] = wr(wreg(1, 2), 64'h0000_00BB_0000_0000);
    a[2] = rd(wreg(1, 2));
    a[3] = rd(wreg(0, 0));
    xs_cycle(a);
    repeat (12) begin
      foreach (a[ch]) a[ch] = rd(wreg(1, ch));
      xs_cycle(a);
    end
    // a commit below a shadow write holds the write; a read above a table write sees it
    foreach (a[ch]) a[ch] = idle_access();
    a[0] = ctrl_write(2, 1);
    a[1] = wr(wreg(2, 2), 64'h0000_00CC_0000_0000);
    a[2] = rd(wreg(2, 2));
    a[3] = rd(wreg(2, 3));
    xs_cycle(a);
    foreach (a[ch]) a[ch] = idle_access();
    a[0] = wr(BLOCK + 16'h200, 64'h1234_5678_9ABC_DEF0, 8'h3C);
    a[1] = rd(BLOCK + 16'h200);
    a[2] = wr(PASID_BLOCK + 16'h8, 64'h0000_0000_0712_3456);
    a[3] = rd(PASID_BLOCK + 16'h8);
    xs_cycle(a);

    // random accesses, with TLPs through windows 0 to 2 beside them
    fork
      begin
        for (int k = 0; k < 3000; k++) begin
          foreach (a[ch]) a[ch] = ($urandom_range(0, 3) == 0) ? idle_access() : rand_access();
          xs_cycle(a);
        end
      end
      begin
        idle_halves = 2;
        for (int k = 0; k < 1200; k++) begin
          w = windows_at(cycle + 1, $urandom_range(0, 2));
          addr = (w.limit >= w.base && $urandom_range(0, 3) != 0) ? rand_addr_in(w) :
              {$urandom, $urandom} & ~64'h3;
          t = mk_small(addr, $urandom_range(0, 2) == 0);
          t.req_id = 16'h0100 + 16'($urandom_range(0, 5));
          if ($urandom_range(0, 2) == 0) begin
            t.pfx_valid = 1;
            t.pfx = pasid_dword(20'($urandom));
          end
          send(t);
        end
      end
    join
  endtask

  // main
  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "windows";
    if (LANES > 1) idle_halves = 2;
    void'($value$plusargs("idle_halves=%d", idle_halves));
    ing_idle();
    for (int lane = 0; lane < LANES; lane++) begin
      ing.dw_count[lane] = '0;
      ing.hdr[lane] = '0;
      ing.payload_dw[lane] = '0;
      ing.hdr_err_type[lane] = ERR_MALFORMED;
      ing.pfx_valid[lane] = 1'b0;
      ing.pfx[lane] = '0;
    end
    ing.parity = '0;
    ing.track_en = '0;
    csr_idle();
    cfg_own = '0;
    cfg_own.link_up = 1'b1;
    cfg_own.mem_space_en = 1'b1;
    cfg_own.reg_bar_base = REG_BAR[63:16];
    cfg_own.bdf = 16'hC0DE;
    cfg_peer = '0;
    cfg_peer.link_up = 1'b1;
    cfg_peer.bdf = PEER_BDF;
    cfg_peer.bus_master_en = 1'b1;
    peer_contained = 1'b0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // a TLP in the first cycle after reset meets the reset windows
    send(mk_write(64'h1000, 1));
    wait_drain();

    if (name == "regs") begin
      test_regs();
    end else if (name == "x16_csr") begin
      test_x16_csr();
    end else begin
      setup_defaults();
      case (name)
        "windows": test_windows();
        "segment": test_segment();
        "rid": test_rid();
        "routing": test_routing();
        "counters": test_counters();
        "commit": test_commit();
        "track": test_track();
        "pasid": test_pasid();
        "pasid_edge": test_pasid_edge();
        "rid_boundary": test_rid_boundary();
        "pasid_boundary": test_pasid_boundary();
        "segment_boundary": test_segment_boundary();
        "reset": test_reset();
        "reset_pfx": test_reset_pfx();
        "x16_tables": test_x16_tables();
        "x16_commit": test_x16_commit();
        "x16_regs": test_x16_regs();
        "x16_desc": test_x16_desc();
        "random": begin
          int at;
          test_segment();
          test_rid();
          for (int i = 0; i < NUM_PASID; i++) begin
            program_pasid(i, 16'($urandom_range(16'h0A00, 16'h0A03)), 20'($urandom_range(0, 3)),
                          PASID_W'($urandom), GUEST_W'($urandom));
          end
          program_pasid_ctrl($urandom, 1, at);
          test_random();
        end
        default: fail($sformatf("unknown test %s", name));
      endcase
    end
    wait_drain();
    repeat (8) @(negedge clk);

    check(exp_p_hdr == got_p_hdr && exp_np_hdr == got_np_hdr, $sformatf(
          "header credits released P %0d NP %0d, expected %0d %0d",
          got_p_hdr,
          got_np_hdr,
          exp_p_hdr,
          exp_np_hdr
          ));
    check(exp_p_data == got_p_data && exp_np_data == got_np_data, $sformatf(
          "data credits released P %0d NP %0d, expected %0d %0d",
          got_p_data,
          got_np_data,
          exp_p_data,
          exp_np_data
          ));
    check(fp_expect.size() == 0 && sop_expect.size() == 0 && desc_expect.size() == 0,
          "expected outputs left over");
    $display("%0d TLPs, %0d checks", sent, checks);
    if (LANES > 1) begin
      $display("x16: %0d beats with two sops, %0d sops in the high half", pair_sops,
               late_lane_sops);
      $display("x16: cycles with both lanes on FP sop %0d, NP %0d, register %0d, local %0d, descriptor %0d",
               pair_fp_sops, pair_np, pair_regs, pair_lreq, pair_desc);
      $display("x16: beats with two translated TLPs %0d, two segment hits %0d, two RID hits %0d, two PASID hits %0d",
               pair_window, pair_seg, pair_rid, pair_pasid);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
