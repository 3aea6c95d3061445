// Unit tests of RX framing: decode and checks, length at eop, link drop, credit return
`timescale 1ns / 1ps

module tb;
  import nk_pkg::*;

  localparam int LATENCY = 2;
  localparam logic [63:0] REG_BAR = 64'h0000_0012_ABCD_0000;
  localparam int WATCHDOG_CYCLES = 400000;

  typedef struct {
    logic [7:0] ft;
    logic [63:0] addr;
    logic [9:0] length;
    logic [3:0] first_be;
    logic [3:0] last_be;
    bit ep;
    int extra_dw;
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
    bit check_hdr;
    tlp_kind_e kind;
    logic [10:0] payload_dw;
    logic reg_hit;
    logic hdr_err;
    err_type_e hdr_err_type;
    logic parity;
    bit err;
    err_type_e etype;
    logic [63:0] addr;
    bit pfx_valid;
    logic [PFX_W-1:0] pfx;
  } beat_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   checks = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  // DUT
  logic rx_valid;
  logic rx_sop;
  logic rx_eop;
  logic [DATA_W-1:0] rx_data;
  logic [DW_CNT_W-1:0] rx_dw_count;
  logic rx_prefix_valid;
  logic [PFX_W-1:0] rx_prefix;
  int pfx_percent = 20;
  logic [CR_HDR_W-1:0] cr_p_hdr;
  logic [CR_DATA_W-1:0] cr_p_data;
  logic [CR_HDR_W-1:0] cr_np_hdr;
  logic [CR_DATA_W-1:0] cr_np_data;
  logic [CR_HDR_W-1:0] cr_cpl_hdr;
  logic [CR_DATA_W-1:0] cr_cpl_data;
  cfg_side_t cfg_own;
  cfg_side_t cfg_peer;
  logic contained;
  logic [MAX_GUESTS-1:0] epoch_parity;
  cr_rel_t rel_xlat;
  cr_rel_t rel_egress;
  cr_rel_t rel_local;
  cr_rel_t rel_cpl;
  logic trk_fp_left;
  logic desc_left;
  err_event_t err;
  nk_ing_if ing ();

  nk_rx_frame #(
      .SIDE(SIDE_C)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_valid(rx_valid),
      .rx_sop(rx_sop),
      .rx_eop(rx_eop),
      .rx_data(rx_data),
      .rx_dw_count(rx_dw_count),
      .rx_cr_p_hdr(cr_p_hdr),
      .rx_cr_p_data(cr_p_data),
      .rx_cr_np_hdr(cr_np_hdr),
      .rx_cr_np_data(cr_np_data),
      .rx_cr_cpl_hdr(cr_cpl_hdr),
      .rx_cr_cpl_data(cr_cpl_data),
      .cfg_own(cfg_own),
      .cfg_peer(cfg_peer),
      .contained(contained),
      .credits_open(1'b1),
      .rx_prefix_valid(rx_prefix_valid),
      .rx_prefix(rx_prefix),
      .epoch_parity(epoch_parity),
      .track_enable('1),
      .cr_rel_xlat(rel_xlat),
      .cr_rel_egress(rel_egress),
      .cr_rel_local(rel_local),
      .cr_rel_cpl(rel_cpl),
      .trk_fp_left(trk_fp_left),
      .desc_left(desc_left),
      .ing(ing),
      .err(err)
  );

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // credit totals seen by the controller model: [type][0 header, 1 data]
  int given[3][2];
  int spent[3][2];

  always @(negedge clk) begin
    if (!rst_n) begin
      check({cr_p_hdr, cr_p_data, cr_np_hdr, cr_np_data, cr_cpl_hdr, cr_cpl_data} == '0,
            "credit returned during reset");
    end else begin
      given[0][0] += cr_p_hdr;
      given[0][1] += cr_p_data;
      given[1][0] += cr_np_hdr;
      given[1][1] += cr_np_data;
      given[2][0] += cr_cpl_hdr;
      given[2][1] += cr_cpl_data;
    end
  end

  // reference model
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

  function automatic int credit_type(tlp_kind_e kind);
    if (kind inside {TK_MRD, TK_NP_UNSUP}) return 1;
    if (kind inside {TK_CPL, TK_CPL_UNSUP}) return 2;
    return 0;
  endfunction

  function automatic int size_bytes(logic [2:0] code);
    return (code > 5) ? 4096 : 128 << code;
  endfunction

  function automatic int len_dw(tlp_t t);
    return (t.length == 0) ? 1024 : int'(t.length);
  endfunction

  function automatic int payload_of(tlp_t t);
    return t.ft[6] ? len_dw(t) : 0;
  endfunction

  function automatic logic [63:0] addr_of(tlp_t t);
    return t.ft[5] ? {t.addr[63:2], 2'b00} : {32'h0, t.addr[31:2], 2'b00};
  endfunction

  // header error of a TLP, or none
  function automatic bit header_error(tlp_t t, output err_type_e etype, output bit reg_hit);
    tlp_kind_e kind;
    int n;
    bit is_mem;
    bit bad_len;
    bit bad_be;
    bit crosses_page;
    bit malformed;
    logic [63:0] addr;
    kind = kind_of(t.ft);
    n = len_dw(t);
    addr = addr_of(t);
    is_mem = t.ft inside {8'h00, 8'h20, 8'h40, 8'h60, 8'h01, 8'h21};
    bad_len = 0;
    if (t.ft inside {8'h02, 8'h42, 8'h04, 8'h44, 8'h05, 8'h45}) bad_len = (n != 1);
    if (t.ft inside {8'h4C, 8'h6C, 8'h4D, 8'h6D}) bad_len = !(n inside {1, 2});
    if (t.ft inside {8'h4E, 8'h6E}) bad_len = !(n inside {2, 4, 8});
    if (n == 1) bad_be = (t.last_be != 0);
    else if (t.first_be == 0 || t.last_be == 0) bad_be = 1;
    else if (n > 2 || addr[2])
      bad_be = !(t.first_be inside {4'hF, 4'hE, 4'hC, 4'h8}) ||
          !(t.last_be inside {4'h1, 4'h3, 4'h7, 4'hF});
    else bad_be = 0;
    crosses_page = (int'(addr[11:0]) + 4 * n) > 4096;
    reg_hit = (kind inside {TK_MWR, TK_MRD}) && cfg_own.mem_space_en &&
        addr[63:16] == REG_BAR[63:16];
    malformed = (kind == TK_MALFORMED) || bad_len || (
        t.ft[6] && 4 * n > size_bytes(cfg_own.max_payload)) || (is_mem && (bad_be || crosses_page)) ||
        (t.pfx_valid && kind inside {TK_CPL, TK_CPL_UNSUP});
    etype = ERR_MALFORMED;
    if (contained && !reg_hit) etype = ERR_CONTAINED_DROP;
    else if (malformed) etype = ERR_MALFORMED;
    else if ((kind inside {TK_MWR, TK_MSG}) && t.ft[6] && t.ep) etype = ERR_POISONED_P;
    else if (!reg_hit && (((kind inside {TK_MWR, TK_CPL}) && t.ft[6] && 4 * n > size_bytes(
            cfg_peer.max_payload
        )) || (kind == TK_MRD && 4 * n > size_bytes(
            cfg_peer.max_read_req
        ))))
      etype = ERR_OVERSIZE;
    else return 0;
    return 1;
  endfunction

  function automatic logic [HDR_W-1:0] encode(tlp_t t);
    logic [31:0] dw0;
    dw0 = {t.ft, 8'h00, 1'b0, t.ep, 4'h0, t.length};
    if (t.ft[5])
      return {t.addr[31:2], 2'b00, t.addr[63:32], 16'h1234, 8'h56, t.last_be, t.first_be, dw0};
    return {32'hDEAD_BEEF, t.addr[31:2], 2'b00, 16'h1234, 8'h56, t.last_be, t.first_be, dw0};
  endfunction

  beat_t expect_q[int];
  int mismatch_tlps = 0;

  task automatic rx_idle();
    rx_valid = 1'b0;
    rx_sop = 1'b0;
    rx_eop = 1'b0;
    rx_data = {16{$urandom}};
    rx_dw_count = 5'($urandom);
    rx_prefix_valid = 1'($urandom);
    rx_prefix = $urandom;
  endtask

  // drive one TLP whose payload is extra_dw dwords off its Length
  task automatic send(tlp_t t, int drop_at = -1);
    int payload;
    int actual;
    int beats;
    beat_t e;
    err_type_e etype;
    bit hdr_err;
    bit reg_hit;
    bit parity;
    bit length_bad;
    tlp_kind_e kind;

    payload = payload_of(t);
    actual  = payload + t.extra_dw;
    if (actual < 0) actual = 0;
    beats = (actual <= 12) ? 1 : 1 + (actual - 12 + 15) / 16;
    length_bad = (actual != payload);
    hdr_err = header_error(t, etype, reg_hit);
    kind = kind_of(t.ft);
    parity = 1'($urandom);

    for (int b = 0; b < beats; b++) begin
      @(negedge clk);
      if (b == drop_at) begin
        // Link drop. Every beat sampled while the link was up goes through, and an open TLP
        // closes with a bad beat in the slot of its first missing beat.
        cfg_own.link_up = 1'b0;
        rx_idle();
        if (b > 0) begin
          e = '{valid: 1, eop: 1, bad: 1, dw_count: 16, default: '0};
          expect_q[cycle+LATENCY] = e;
        end
        @(negedge clk);
        return;
      end
      rx_valid = 1'b1;
      rx_sop   = (b == 0);
      rx_eop   = (b == beats - 1);
      rx_data  = {16{$urandom}};
      if (b == 0) rx_data[HDR_W-1:0] = encode(t);
      // the prefix sideband counts only with sop
      rx_prefix_valid = (b == 0) ? t.pfx_valid : 1'($urandom);
      rx_prefix = (b == 0) ? t.pfx : $urandom;
      rx_dw_count = (b == beats - 1) ? DW_CNT_W'((actual <= 12) ? actual + 4 :
                                                 ((actual - 13) % 16) + 1) : DW_CNT_W'(16);
      // parity is sampled one cycle after the sop reaches the pins
      epoch_parity = (b < 2) ? parity : !parity;
      e = '{
          valid: 1,
          sop: rx_sop,
          eop: rx_eop,
          data: rx_data,
          dw_count: rx_dw_count,
          default: '0
      };
      e.pfx_valid = t.pfx_valid;
      e.pfx = t.pfx_valid ? t.pfx : '0;
      e.bad = rx_eop && length_bad;
      if (b == 0) begin
        e.check_hdr = 1;
        e.kind = kind;
        e.payload_dw = 11'(payload);
        e.reg_hit = reg_hit;
        e.hdr_err = hdr_err;
        e.hdr_err_type = etype;
        e.parity = parity;
        e.addr = addr_of(t);
        spent[credit_type(kind)][0] += 1;
        spent[credit_type(kind)][1] += (payload + 3) / 4;
      end
      if (b == 0 && hdr_err) begin
        e.err   = 1;
        e.etype = etype;
      end else if (rx_eop && length_bad && !hdr_err) begin
        e.err   = 1;
        e.etype = ERR_MALFORMED;
      end else if (b == 0 && kind == TK_CPL && t.ft[6] && t.ep) begin
        e.err   = 1;
        e.etype = ERR_POISONED_CPL;
      end
      expect_q[cycle+LATENCY] = e;
    end
    if (length_bad) mismatch_tlps++;
    @(negedge clk);
    rx_idle();
    // a link drop right after the last beat leaves the TLP whole
    if (drop_at == beats) cfg_own.link_up = 1'b0;
  endtask

  // ingress monitor
  always @(negedge clk) begin
    if (rst_n) begin
      if (expect_q.exists(cycle)) begin
        beat_t e;
        e = expect_q[cycle];
        expect_q.delete(cycle);
        check(ing.valid[0] && ing.sop[0] == e.sop && ing.eop[0] == e.eop, "ingress framing");
        check(ing.bad[0] == e.bad, $sformatf("bad got %0d expected %0d", ing.bad[0], e.bad));
        if (!e.bad || e.sop) check(ing.data[0] == e.data, "ingress data");
        if (e.eop && !e.bad) check(ing.dw_count[0] == e.dw_count, "ingress dw_count");
        if (e.check_hdr) begin
          check(ing.hdr[0].kind == e.kind, $sformatf(
                "kind got %s expected %s", ing.hdr[0].kind.name(), e.kind.name()));
          check(ing.payload_dw[0] == e.payload_dw, "payload_dw");
          check(ing.reg_hit[0] == e.reg_hit, "reg_hit");
          check(ing.hdr_err[0] == e.hdr_err, $sformatf(
                "hdr_err got %0d (%s) expected %0d (%s), header %h",
                ing.hdr_err[0],
                ing.hdr_err_type[0].name(),
                e.hdr_err,
                e.hdr_err_type.name(),
                ing.data[0][127:0]
                ));
          if (e.hdr_err)
            check(ing.hdr_err_type[0] == e.hdr_err_type, $sformatf(
                  "hdr_err_type got %s expected %s", ing.hdr_err_type[0].name(), e.hdr_err_type.name()
                  ));
          check(ing.parity == e.parity, "parity");
          if (e.kind inside {TK_MWR, TK_MRD}) check(ing.hdr[0].addr == e.addr, "address");
          check(ing.hdr[0].req_id == 16'h1234 || e.kind inside {TK_CPL, TK_CPL_UNSUP}, "req_id");
        end
        if (e.check_hdr || e.err) begin
          check(ing.pfx_valid[0] == e.pfx_valid && (!e.pfx_valid || ing.pfx[0] == e.pfx), $sformatf(
                "ingress prefix got %0d %h expected %0d %h", ing.pfx_valid[0], ing.pfx[0], e.pfx_valid,
                e.pfx));
        end
        check(err.valid == e.err, $sformatf("err.valid got %0d expected %0d", err.valid, e.err));
        if (e.err) begin
          check(err.etype == e.etype && err.side == SIDE_C, $sformatf(
                "err type got %s expected %s", err.etype.name(), e.etype.name()));
          check(err.pfx_valid == e.pfx_valid && err.pfx == e.pfx, $sformatf(
                "err prefix got %0d %h expected %0d %h", err.pfx_valid, err.pfx, e.pfx_valid,
                e.pfx));
        end
      end else begin
        check(!ing.valid[0] && !err.valid, "unexpected ingress beat");
      end
    end
  end

  // stimulus
  logic [7:0] all_types[] = '{
      8'h00,
      8'h20,
      8'h40,
      8'h60,
      8'h01,
      8'h21,
      8'h02,
      8'h42,
      8'h04,
      8'h44,
      8'h05,
      8'h45,
      8'h0A,
      8'h4A,
      8'h0B,
      8'h4B,
      8'h4C,
      8'h6C,
      8'h4D,
      8'h6D,
      8'h4E,
      8'h6E,
      8'h30,
      8'h74,
      8'h10,
      8'h1B,
      8'h9A
  };

  function automatic tlp_t rand_tlp();
    tlp_t t;
    int   pick;
    pick = $urandom_range(0, 99);
    t.ft = (pick < 60) ? all_types[$urandom_range(0, 3)] :
        all_types[$urandom_range(0, all_types.size()-1)];
    t.addr = {($urandom_range(0, 1) ? 32'h0 : $urandom), $urandom};
    if ($urandom_range(0, 9) == 0) t.addr = {REG_BAR[63:16], 16'($urandom)};
    if (!t.ft[5]) t.addr[63:32] = 0;
    case ($urandom_range(
        0, 5
    ))
      0: t.length = 10'd1;
      1: t.length = 10'd2;
      2: t.length = 10'($urandom_range(1, 16));
      3: t.length = 10'($urandom_range(1, 1023));
      default: t.length = 10'($urandom_range(1, 140));
    endcase
    // non-posted data credits cover 64 dwords
    if (credit_type(kind_of(t.ft)) == 1 && t.ft[6] && (t.length > 64 || t.length == 0)) begin
      t.length = 10'($urandom_range(1, 64));
    end
    t.first_be = ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
    t.last_be = (t.length == 1) ? (($urandom_range(0, 7) == 0) ? 4'hF : 4'h0) :
        (($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF);
    t.ep = ($urandom_range(0, 9) == 0);
    t.extra_dw = 0;
    if (t.ft[6] && $urandom_range(0, 7) == 0) t.extra_dw = $urandom_range(0, 1) ? 1 : -1;
    if (t.ft[6] && $urandom_range(0, 15) == 0) t.extra_dw = int'($urandom_range(0, 40)) - 20;
    if (!t.ft[6] && $urandom_range(0, 15) == 0) t.extra_dw = $urandom_range(1, 3);
    t.pfx_valid = ($urandom_range(0, 99) < pfx_percent);
    t.pfx = ($urandom_range(0, 3) == 0) ? $urandom : {PFX_PASID, 24'($urandom)};
    return t;
  endfunction

  // the controller model spends only what it was given
  task automatic wait_credit(tlp_t t);
    int kind_type;
    kind_type = credit_type(kind_of(t.ft));
    for (int guard = 0;; guard++) begin
      if (guard == 1000) begin
        check(0, $sformatf(
              "no credit for type %0d: given %0d/%0d spent %0d/%0d need %0d",
              kind_type,
              given[kind_type][0],
              given[kind_type][1],
              spent[kind_type][0],
              spent[kind_type][1],
              (payload_of(
                  t
              ) + 3) / 4
              ));
        break;
      end
      if (!(given[kind_type][0] - spent[kind_type][0] < 1 ||
           given[kind_type][1] - spent[kind_type][1] < (payload_of(
              t
          ) + 3) / 4))
        break;
      release_all();
      @(negedge clk);
    end
  endtask

  // return everything spent so far through the four release inputs
  int released[3][2];

  task automatic release_all();
    cr_rel_t rel;
    int budget;
    rel = CR_REL_NONE;
    budget = spent[0][0] - released[0][0];
    rel.p_hdr = 2'((budget > 3) ? 3 : budget);
    budget = spent[0][1] - released[0][1];
    rel.p_data = 7'((budget > 100) ? 100 : budget);
    budget = spent[1][0] - released[1][0];
    rel.np_hdr = 2'((budget > 3) ? 3 : budget);
    budget = spent[1][1] - released[1][1];
    rel.np_data = 7'((budget > 100) ? 100 : budget);
    budget = spent[2][0] - released[2][0];
    rel.cpl_hdr = 2'((budget > 3) ? 3 : budget);
    budget = spent[2][1] - released[2][1];
    rel.cpl_data = 7'((budget > 100) ? 100 : budget);
    released[0][0] += rel.p_hdr;
    released[0][1] += rel.p_data;
    released[1][0] += rel.np_hdr;
    released[1][1] += rel.np_data;
    released[2][0] += rel.cpl_hdr;
    released[2][1] += rel.cpl_data;
    case ($urandom_range(
        0, 3
    ))
      0: rel_xlat = rel;
      1: rel_egress = rel;
      2: rel_local = rel;
      default: rel_cpl = rel;
    endcase
    @(negedge clk);
    rel_xlat = CR_REL_NONE;
    rel_egress = CR_REL_NONE;
    rel_local = CR_REL_NONE;
    rel_cpl = CR_REL_NONE;
  endtask

  task automatic settle_credits();
    for (int k = 0; k < 400; k++) release_all();
    repeat (4) @(negedge clk);
  endtask

  task automatic check_full_credit(string when);
    for (int k = 0; k < 3; k++) begin
      check(
          given[k][0] - spent[k][0] == (k == 0 ? RX_P_HDR_CREDITS :
                                          k == 1 ? RX_NP_HDR_CREDITS : RX_CPL_HDR_CREDITS),
          $sformatf("%s: type %0d header credit %0d", when, k, given[k][0] - spent[k][0]));
      check(
          given[k][1] - spent[k][1] == (k == 0 ? RX_P_DATA_CREDITS :
                                          k == 1 ? RX_NP_DATA_CREDITS : RX_CPL_DATA_CREDITS),
          $sformatf("%s: type %0d data credit %0d", when, k, given[k][1] - spent[k][1]));
    end
  endtask

  task automatic test_decode();
    tlp_t t;
    for (int k = 0; k < 1500; k++) begin
      // settings are sampled one cycle after the sop reaches the pins
      @(negedge clk);
      if (k % 200 == 0) begin
        cfg_own.max_payload   = 3'($urandom_range(0, 5));
        cfg_peer.max_payload  = 3'($urandom_range(0, 5));
        cfg_peer.max_read_req = 3'($urandom_range(0, 5));
        cfg_own.mem_space_en  = ($urandom_range(0, 7) != 0);
      end
      contained = ($urandom_range(0, 19) == 0);
      t = rand_tlp();
      wait_credit(t);
      send(t);
      if ($urandom_range(0, 3) == 0) release_all();
    end
    contained = 1'b0;
    check(mismatch_tlps > 100, "too few length mismatches sent");
  endtask

  // link drop at every beat of a six-beat write and right after it, then traffic again
  task automatic test_link();
    tlp_t t;
    settle_credits();
    check_full_credit("after reset");
    for (int at = 0; at <= 6; at++) begin
      t = '{
          ft: 8'h60,
          addr: 64'h0000_0001_0000_0000,
          length: 10'd80,
          first_be: 4'hF,
          last_be: 4'hF,
          ep: 0,
          extra_dw: 0,
          pfx_valid: 0,
          pfx: 0
      };
      wait_credit(t);
      send(t, at);
      // beats sent while the link is down are ignored
      rx_valid = 1'b1;
      rx_sop   = 1'b0;
      repeat (3) @(negedge clk);
      rx_idle();
      cfg_own.link_up = 1'b1;
      for (int k = 0; k < 3; k++) given[k] = spent[k];
      // a held buffer is still owed; only the free space comes back at link up
      repeat (4) @(negedge clk);
      check(given[0][0] - spent[0][0] == RX_P_HDR_CREDITS - (spent[0][0] - released[0][0]),
            $sformatf("free header credit at link up %0d", given[0][0] - spent[0][0]));
      settle_credits();
      check_full_credit("after link up");
      send('{ft: 8'h40, addr: 64'h1000, length: 10'd4, first_be: 4'hF, last_be: 4'hF, ep: 0,
             pfx_valid: 0, pfx: 0,
           extra_dw: 0});
    end
  endtask

  // a tracked write frees its P header only when both the FP entry and the descriptor left
  task automatic pulse(bit fp_left, bit descriptor_left);
    trk_fp_left = fp_left;
    desc_left   = descriptor_left;
    @(negedge clk);
    trk_fp_left = 1'b0;
    desc_left   = 1'b0;
  endtask

  task automatic expect_tracked(int start_count, int count);
    repeat (4) @(negedge clk);
    check(given[0][0] == start_count + count, $sformatf(
          "tracked release %0d, expected %0d", given[0][0] - start_count, count));
  endtask

  // a tracked write frees its P header only when both the FP entry and the descriptor left
  task automatic test_tracked();
    int   start_count;
    tlp_t t;
    t = '{
        ft: 8'h40,
        addr: 64'h3000,
        length: 10'd4,
        first_be: 4'hF,
        last_be: 4'hF,
        ep: 0,
        extra_dw: 0,
        pfx_valid: 0,
        pfx: 0
    };
    repeat (6) send(t);
    released[0][0] += 6;
    settle_credits();
    start_count = given[0][0];
    // four FP leaves, then three descriptors
    repeat (4) pulse(1, 0);
    expect_tracked(start_count, 0);
    repeat (3) pulse(0, 1);
    expect_tracked(start_count, 3);
    // both in one cycle with one FP leave outstanding, then the last descriptor
    pulse(1, 1);
    expect_tracked(start_count, 4);
    pulse(0, 1);
    expect_tracked(start_count, 5);
    // descriptor first
    pulse(0, 1);
    expect_tracked(start_count, 5);
    pulse(1, 0);
    expect_tracked(start_count, 6);
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "decode";
    rx_idle();
    cfg_own = '0;
    cfg_own.link_up = 1'b1;
    cfg_own.mem_space_en = 1'b1;
    cfg_own.reg_bar_base = REG_BAR[63:16];
    cfg_own.max_payload = 3'd2;
    cfg_peer = '0;
    cfg_peer.link_up = 1'b1;
    cfg_peer.max_payload = 3'd2;
    cfg_peer.max_read_req = 3'd2;
    contained = 1'b0;
    epoch_parity = 1'b0;
    rel_xlat = CR_REL_NONE;
    rel_egress = CR_REL_NONE;
    rel_local = CR_REL_NONE;
    rel_cpl = CR_REL_NONE;
    trk_fp_left = 1'b0;
    desc_left = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // a TLP in the first cycle after reset goes through once its credit has arrived
    send('{ft: 8'h40, addr: 64'h2000, length: 10'd1, first_be: 4'hF, last_be: 4'h0, ep: 0,
         extra_dw: 0, pfx_valid: 0, pfx: 0});

    case (name)
      "decode": test_decode();
      "prefix": begin
        // completions carry half of the prefixes here
        pfx_percent = 70;
        all_types = new[all_types.size() + 6] (all_types);
        for (int i = 1; i <= 6; i++) all_types[all_types.size()-i] = (i % 2) ? 8'h4A : 8'h0A;
        test_decode();
      end
      "link": test_link();
      "tracked": test_tracked();
      default: check(0, $sformatf("unknown test %s", name));
    endcase
    settle_credits();
    check_full_credit("at the end");
    check(expect_q.size() == 0, "expected beats left over");
    $display("%0d checks", checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
