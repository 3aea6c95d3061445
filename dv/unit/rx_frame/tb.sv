// Unit tests of RX framing: decode and checks, length at eop, link drop, credit return
`timescale 1ns / 1ps

module tb #(
    parameter bit X16_EN = 1'b0
);
  import nk_pkg::*;

  localparam int LANES = X16_EN ? 2 : 1;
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

  // one expected half on the ingress interface; tlp is -1 for the half that closes a TLP
  // at link down
  typedef struct {
    int tlp;
    bit sop;
    bit eop;
    bit length_bad;
    logic [DATA_W-1:0] data;
    logic [DW_CNT_W-1:0] dw_count;
  } half_t;

  // what decode sees in RX cycle 1
  typedef struct {
    cfg_side_t own;
    cfg_side_t peer;
    logic contained;
    logic [MAX_GUESTS-1:0] parity;
    logic [MAX_GUESTS-1:0] track_en;
  } env_t;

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
  logic [LANES-1:0] rx_valid;
  logic [LANES-1:0] rx_sop;
  logic [LANES-1:0] rx_eop;
  logic [LANES*DATA_W-1:0] rx_data;
  logic [LANES*DW_CNT_W-1:0] rx_dw_count;
  logic [LANES-1:0] rx_prefix_valid;
  logic [LANES*PFX_W-1:0] rx_prefix;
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
  logic [MAX_GUESTS-1:0] track_enable;
  cr_rel_t rel_xlat;
  cr_rel_t rel_egress;
  cr_rel_t rel_local;
  cr_rel_t rel_cpl;
  logic [LANES-1:0] trk_fp_left;
  logic [LANES-1:0] desc_left;
  err_event_t [LANES-1:0] err;
  nk_ing_if #(.LANES(LANES)) ing ();

  nk_rx_frame #(
      .SIDE (SIDE_C),
      .LANES(LANES)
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
      .track_enable(track_enable),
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

  // the inputs as the DUT samples them at the end of each cycle
  env_t env_hist[int];

  always @(posedge clk) begin
    env_hist[cycle] = '{
        own: cfg_own,
        peer: cfg_peer,
        contained: contained,
        parity: epoch_parity,
        track_en: track_enable
    };
    if (env_hist.exists(cycle - 64)) env_hist.delete(cycle - 64);
  end

  // buffer sizes of the three credit types: [type][0 header, 1 data]
  function automatic int total(int kind_type, int data);
    int per_lane;
    case (kind_type)
      0: per_lane = data ? RX_P_DATA_CREDITS : RX_P_HDR_CREDITS;
      1: per_lane = data ? RX_NP_DATA_CREDITS : RX_NP_HDR_CREDITS;
      default: per_lane = data ? RX_CPL_DATA_CREDITS : RX_CPL_HDR_CREDITS;
    endcase
    return LANES * per_lane;
  endfunction

  // Credit totals seen by the controller model, and what the bench has released. What the
  // controller holds and what buffers hold never add up to more than the buffer size.
  int given[3][2];
  int spent[3][2];
  int released[3][2];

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
      for (int k = 0; k < 3; k++) begin
        for (int d = 0; d < 2; d++) begin
          check(given[k][d] - released[k][d] <= total(k, d), $sformatf(
                "type %0d %s credit over the buffer: given %0d released %0d", k,
                d ? "data" : "header", given[k][d], released[k][d]));
        end
      end
    end
  end

  // credit outputs zero in every cycle with the link down or the reset low, sampled as the
  // controller does
  logic returning;
  int reset_cycles = 0;

  always @(posedge clk) begin
    returning = {cr_p_hdr, cr_p_data, cr_np_hdr, cr_np_data, cr_cpl_hdr, cr_cpl_data} != '0;
    if (rst_n && !cfg_own.link_up) check(!returning, "credit returned while the link is down");
    if (!rst_n) begin
      check(returning === 1'b0, "credit returned in reset");
      reset_cycles++;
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

  // header error of a TLP as decode sees it with the given inputs, or none
  function automatic bit header_error(tlp_t t, env_t env, output err_type_e etype,
                                      output bit reg_hit);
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
    reg_hit = (kind inside {TK_MWR, TK_MRD}) && env.own.mem_space_en &&
        addr[63:16] == REG_BAR[63:16];
    malformed = (kind == TK_MALFORMED) || bad_len ||
        (t.ft[6] && 4 * n > size_bytes(env.own.max_payload)) ||
        (is_mem && (bad_be || crosses_page)) || (t.pfx_valid && kind inside {TK_CPL, TK_CPL_UNSUP});
    etype = ERR_MALFORMED;
    if (env.contained && !reg_hit) etype = ERR_CONTAINED_DROP;
    else if (malformed) etype = ERR_MALFORMED;
    else if ((kind inside {TK_MWR, TK_MSG}) && t.ft[6] && t.ep) etype = ERR_POISONED_P;
    else if (!reg_hit && (((kind inside {TK_MWR, TK_CPL}) && t.ft[6] &&
                           4 * n > size_bytes(env.peer.max_payload)) ||
                          (kind == TK_MRD && 4 * n > size_bytes(env.peer.max_read_req))))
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


  // TLPs driven so far, with the cycle in which each sop was on the pins
  tlp_t sent[int];
  int sent_drive[int];
  bit sent_hdr_err[int];
  int sent_count = 0;
  int mismatch_tlps = 0;

  // expected halves, keyed by cycle * 2 + lane
  half_t expect_q[int];

  function automatic int slot(int at_cycle, int lane);
    return at_cycle * 2 + lane;
  endfunction

  // ingress monitor, lane 0 first
  always @(negedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) check_half(lane);
    end
  end

  function automatic void check_half(int lane);
    half_t e;
    tlp_t t;
    env_t env;
    bit hdr_err;
    bit reg_hit;
    bit err_expected;
    err_type_e etype;
    err_type_e err_expected_type;
    string where;
    where = $sformatf("half %0d", lane);
    if (!expect_q.exists(slot(cycle, lane))) begin
      check(!ing.valid[lane] && !err[lane].valid, {where, ": unexpected ingress half"});
      return;
    end
    e = expect_q[slot(cycle, lane)];
    expect_q.delete(slot(cycle, lane));
    check(ing.valid[lane] && ing.sop[lane] == e.sop && ing.eop[lane] == e.eop, $sformatf(
          "%s: framing got valid %0d sop %0d eop %0d expected sop %0d eop %0d", where,
          ing.valid[lane], ing.sop[lane], ing.eop[lane], e.sop, e.eop));
    if (e.tlp < 0) begin
      check(ing.bad[lane] && ing.dw_count[lane] == DW_CNT_W'(BEAT_DW),
            {where, ": link drop closing half"});
      check(!err[lane].valid, {where, ": error with a link drop closing half"});
      return;
    end

    t = sent[e.tlp];
    err_expected = 0;
    err_expected_type = ERR_MALFORMED;
    check(ing.bad[lane] == (e.eop && e.length_bad), $sformatf(
          "%s: bad got %0d expected %0d", where, ing.bad[lane], e.eop && e.length_bad));
    check(ing.data[lane] == e.data, {where, ": ingress data"});
    if (e.eop) check(ing.dw_count[lane] == e.dw_count, {where, ": ingress dw_count"});
    check(ing.pfx_valid[lane] == t.pfx_valid && (!t.pfx_valid || ing.pfx[lane] == t.pfx),
          $sformatf("%s: ingress prefix got %0d %h expected %0d %h", where, ing.pfx_valid[lane],
                    ing.pfx[lane], t.pfx_valid, t.pfx));

    if (e.sop) begin
      env = env_hist[sent_drive[e.tlp]+1];
      hdr_err = header_error(t, env, etype, reg_hit);
      sent_hdr_err[e.tlp] = hdr_err;
      check(ing.hdr[lane].kind == kind_of(t.ft), $sformatf(
            "%s: kind got %s expected %s", where, ing.hdr[lane].kind.name(), kind_of(t.ft).name()));
      check(ing.payload_dw[lane] == 11'(payload_of(t)), {where, ": payload_dw"});
      check(ing.reg_hit[lane] == reg_hit, {where, ": reg_hit"});
      check(ing.hdr_err[lane] == hdr_err, $sformatf(
            "%s: hdr_err got %0d (%s) expected %0d (%s), header %h", where, ing.hdr_err[lane],
            ing.hdr_err_type[lane].name(), hdr_err, etype.name(), ing.data[lane][127:0]));
      if (hdr_err) begin
        check(ing.hdr_err_type[lane] == etype, $sformatf(
              "%s: hdr_err_type got %s expected %s", where, ing.hdr_err_type[lane].name(),
              etype.name()));
      end
      check(ing.parity == env.parity && ing.track_en == env.track_en, $sformatf(
            "%s: parity %h enable %h expected %h %h", where, ing.parity, ing.track_en,
            env.parity, env.track_en));
      if (kind_of(t.ft) inside {TK_MWR, TK_MRD}) begin
        check(ing.hdr[lane].addr == addr_of(t), {where, ": address"});
      end
      check(ing.hdr[lane].req_id == 16'h1234 || kind_of(t.ft) inside {TK_CPL, TK_CPL_UNSUP},
            {where, ": req_id"});
      if (hdr_err) begin
        err_expected = 1;
        err_expected_type = etype;
      end else if (e.eop && e.length_bad) begin
        err_expected = 1;
      end else if (kind_of(t.ft) == TK_CPL && t.ft[6] && t.ep) begin
        err_expected = 1;
        err_expected_type = ERR_POISONED_CPL;
      end
    end else if (e.eop && e.length_bad && !sent_hdr_err[e.tlp]) begin
      err_expected = 1;
    end

    check(err[lane].valid == err_expected, $sformatf(
          "%s: err.valid got %0d expected %0d", where, err[lane].valid, err_expected));
    if (err_expected) begin
      check(err[lane].etype == err_expected_type && err[lane].side == SIDE_C, $sformatf(
            "%s: err type got %s expected %s", where, err[lane].etype.name(),
            err_expected_type.name()));
      check(err[lane].hdr == encode(t), {where, ": err header"});
      check(err[lane].pfx_valid == t.pfx_valid && err[lane].pfx == (t.pfx_valid ? t.pfx : '0),
            $sformatf("%s: err prefix got %0d %h expected %0d %h", where, err[lane].pfx_valid,
                      err[lane].pfx, t.pfx_valid, t.pfx));
    end
  endfunction

  // Beat driver. The beat under construction is filled half by half, lane 0 first, and the
  // halves left over stay idle. The tracker inputs change every beat.
  int fill = LANES;

  task automatic idle_lane(int lane);
    rx_valid[lane] = 1'b0;
    rx_sop[lane] = 1'b0;
    rx_eop[lane] = 1'b0;
    rx_data[lane*DATA_W+:DATA_W] = {16{$urandom}};
    rx_dw_count[lane*DW_CNT_W+:DW_CNT_W] = 5'($urandom);
    rx_prefix_valid[lane] = 1'($urandom);
    rx_prefix[lane*PFX_W+:PFX_W] = $urandom;
  endtask

  task automatic rx_idle();
    for (int lane = 0; lane < LANES; lane++) idle_lane(lane);
  endtask

  // settings may change at any beat in the stream tests
  bit vary_cfg = 0;

  task automatic new_beat();
    @(negedge clk);
    rx_idle();
    epoch_parity = MAX_GUESTS'($urandom);
    track_enable = MAX_GUESTS'($urandom);
    if (vary_cfg) begin
      contained = ($urandom_range(0, 19) == 0);
      if ($urandom_range(0, 99) == 0) begin
        cfg_own.max_payload   = 3'($urandom_range(0, 5));
        cfg_peer.max_payload  = 3'($urandom_range(0, 5));
        cfg_peer.max_read_req = 3'($urandom_range(0, 5));
        cfg_own.mem_space_en  = ($urandom_range(0, 7) != 0);
      end
    end
    fill = 0;
  endtask

  task automatic next_lane(output int lane);
    if (fill == LANES) new_beat();
    lane = fill;
    fill++;
  endtask

  task automatic idle_half();
    int lane;
    next_lane(lane);
  endtask

  // the rest of the beat stays idle, and so does one whole beat after it
  task automatic idle_beat();
    fill = LANES;
    new_beat();
    fill = LANES;
  endtask

  function automatic int actual_of(tlp_t t);
    int actual;
    actual = payload_of(t) + t.extra_dw;
    return (actual < 0) ? 0 : actual;
  endfunction

  function automatic int halves_of(tlp_t t);
    int actual;
    actual = actual_of(t);
    return (actual <= 12) ? 1 : 1 + (actual - 12 + 15) / 16;
  endfunction

  function automatic int new_tlp(tlp_t t);
    sent[sent_count] = t;
    sent_hdr_err[sent_count] = 0;
    if (actual_of(t) != payload_of(t)) mismatch_tlps++;
    return sent_count++;
  endfunction

  // Drive half h of a TLP in a lane of the current beat. A half that the link drop hides
  // is driven the same way but not expected, and its sop spends no credit.
  task automatic drive_half(int lane, int id, int h, bit seen = 1);
    tlp_t t;
    half_t e;
    int actual;
    int halves;
    logic [DATA_W-1:0] data;
    t = sent[id];
    actual = actual_of(t);
    halves = halves_of(t);
    data = {16{$urandom}};
    if (h == 0) data[HDR_W-1:0] = encode(t);
    rx_valid[lane] = 1'b1;
    rx_sop[lane] = (h == 0);
    rx_eop[lane] = (h == halves - 1);
    rx_data[lane*DATA_W+:DATA_W] = data;
    rx_dw_count[lane*DW_CNT_W+:DW_CNT_W] = (h < halves - 1) ? DW_CNT_W'(16) :
        DW_CNT_W'((actual <= 12) ? actual + 4 : ((actual - 13) % 16) + 1);
    // the prefix sideband counts only with sop
    rx_prefix_valid[lane] = (h == 0) ? t.pfx_valid : 1'($urandom);
    rx_prefix[lane*PFX_W+:PFX_W] = (h == 0) ? t.pfx : $urandom;
    if (!seen) return;
    if (h == 0) begin
      sent_drive[id] = cycle;
      spent[credit_type(kind_of(t.ft))][0] += 1;
      spent[credit_type(kind_of(t.ft))][1] += (payload_of(t) + 3) / 4;
    end
    e = '{
        tlp: id,
        sop: (h == 0),
        eop: (h == halves - 1),
        length_bad: (actual != payload_of(t)),
        data: data,
        dw_count: rx_dw_count[lane*DW_CNT_W+:DW_CNT_W]
    };
    expect_q[slot(cycle + LATENCY, lane)] = e;
  endtask

  // a whole TLP from the next free half on
  task automatic put_tlp(tlp_t t);
    int id;
    int lane;
    id = new_tlp(t);
    for (int h = 0; h < halves_of(t); h++) begin
      next_lane(lane);
      drive_half(lane, id, h);
    end
  endtask

  // one TLP in its own beats, followed by an idle beat
  task automatic send(tlp_t t);
    fill = LANES;
    put_tlp(t);
    idle_beat();
  endtask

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

  // a random TLP, of the given entry of all_types if one is given
  function automatic tlp_t rand_tlp(int type_index = -1);
    tlp_t t;
    int   pick;
    pick = $urandom_range(0, 99);
    t.ft = (pick < 60) ? all_types[$urandom_range(0, 3)] :
        all_types[$urandom_range(0, all_types.size()-1)];
    if (type_index >= 0) t.ft = all_types[type_index];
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

  // one TLP of one half: at most 12 payload dwords as sent
  function automatic tlp_t one_half(tlp_t t);
    if (t.ft[6] && (t.length > 12 || t.length == 0)) begin
      t.length = 10'($urandom_range(1, 12));
      t.last_be = (t.length == 1) ? 4'h0 : 4'hF;
    end
    if (payload_of(t) + t.extra_dw > 12) t.extra_dw = 12 - payload_of(t);
    return t;
  endfunction

  function automatic bit has_credit(int need[3][2]);
    for (int k = 0; k < 3; k++) begin
      if (given[k][0] - spent[k][0] < need[k][0] || given[k][1] - spent[k][1] < need[k][1]) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic void add_need(ref int need[3][2], input tlp_t t);
    need[credit_type(kind_of(t.ft))][0] += 1;
    need[credit_type(kind_of(t.ft))][1] += (payload_of(t) + 3) / 4;
  endfunction

  // the controller model spends only what it was given
  task automatic wait_credit(tlp_t t);
    int need[3][2];
    need = '{default: '{default: 0}};
    add_need(need, t);
    for (int guard = 0;; guard++) begin
      if (guard == 1000) begin
        check(0, $sformatf("no credit for type %0d: given %0d/%0d spent %0d/%0d",
                           credit_type(kind_of(t.ft)), given[credit_type(kind_of(t.ft))][0],
                           given[credit_type(kind_of(t.ft))][1],
                           spent[credit_type(kind_of(t.ft))][0],
                           spent[credit_type(kind_of(t.ft))][1]));
        break;
      end
      if (has_credit(need)) break;
      release_all();
      @(negedge clk);
    end
  endtask

  // In the stream tests credit comes back in the background, and the controller fills idle
  // halves while it waits.
  int credit_waits = 0;

  task automatic stream_credit(int need[3][2]);
    for (int guard = 0; !has_credit(need); guard++) begin
      if (guard == 4000) begin
        check(0, "no credit in the stream");
        break;
      end
      credit_waits++;
      idle_half();
    end
  endtask

  task automatic clear_release();
    rel_xlat = CR_REL_NONE;
    rel_egress = CR_REL_NONE;
    rel_local = CR_REL_NONE;
    rel_cpl = CR_REL_NONE;
    trk_fp_left = '0;
    desc_left = '0;
  endtask

  // return everything spent so far through one of the four release inputs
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
    clear_release();
  endtask

  task automatic settle_credits();
    for (int k = 0; k < 400; k++) release_all();
    repeat (4) @(negedge clk);
  endtask

  task automatic check_full_credit(string when);
    for (int k = 0; k < 3; k++) begin
      for (int d = 0; d < 2; d++) begin
        check(given[k][d] - spent[k][d] == total(k, d), $sformatf(
              "%s: type %0d %s credit %0d, expected %0d", when, k, d ? "data" : "header",
              given[k][d] - spent[k][d], total(k, d)));
      end
    end
  endtask

  // Background releases for the stream tests: every source frees up to three headers and
  // 127 data credits per type and cycle, and tracked posted writes leave as FP and
  // descriptor pulses of up to one per lane, each stream on its own.
  bit auto_release = 0;
  int release_percent = 50;
  int trk_fp_owed = 0;
  int trk_desc_owed = 0;

  function automatic logic [LANES-1:0] pulses(ref int owed);
    logic [LANES-1:0] bits;
    bits = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (owed > 0 && $urandom_range(0, 99) < release_percent) begin
        bits[lane] = 1'b1;
        owed--;
      end
    end
    return bits;
  endfunction

  function automatic int take_some(ref int left, input int most);
    int amount;
    amount = (left < most) ? left : most;
    amount = $urandom_range(0, amount);
    left -= amount;
    return amount;
  endfunction

  // A sop spends its credit in RX cycle 1, so a release may cover only sops driven before
  // the last clock edge.
  int spent_sampled[3][2];
  bit stop_request = 0;

  always @(posedge clk) spent_sampled = spent;

  always @(negedge clk) begin
    if (auto_release && stop_request && trk_fp_owed == 0 && trk_desc_owed == 0) begin
      clear_release();
      auto_release = 0;
      stop_request = 0;
    end else if (auto_release) begin
      cr_rel_t rel[4];
      int hdr_left[3];
      int data_left[3];
      int tracked;
      for (int k = 0; k < 3; k++) begin
        hdr_left[k]  = spent_sampled[k][0] - released[k][0];
        data_left[k] = spent_sampled[k][1] - released[k][1];
      end
      // tracked posted writes first
      tracked = 0;
      if ($urandom_range(0, 99) < release_percent) tracked = take_some(hdr_left[0], LANES);
      released[0][0] += tracked;
      trk_fp_owed += tracked;
      trk_desc_owed += tracked;
      for (int source = 0; source < 4; source++) begin
        rel[source] = CR_REL_NONE;
        if ($urandom_range(0, 99) >= release_percent) continue;
        rel[source].p_hdr = 2'(take_some(hdr_left[0], 3));
        rel[source].np_hdr = 2'(take_some(hdr_left[1], 3));
        rel[source].cpl_hdr = 2'(take_some(hdr_left[2], 3));
        rel[source].p_data = 7'(take_some(data_left[0], 127));
        rel[source].np_data = 7'(take_some(data_left[1], 127));
        rel[source].cpl_data = 7'(take_some(data_left[2], 127));
        released[0][0] += rel[source].p_hdr;
        released[1][0] += rel[source].np_hdr;
        released[2][0] += rel[source].cpl_hdr;
        released[0][1] += rel[source].p_data;
        released[1][1] += rel[source].np_data;
        released[2][1] += rel[source].cpl_data;
      end
      rel_xlat = rel[0];
      rel_egress = rel[1];
      rel_local = rel[2];
      rel_cpl = rel[3];
      trk_fp_left = pulses(trk_fp_owed);
      desc_left = pulses(trk_desc_owed);
    end
  end

  // stop the background releases once every tracked pulse has left
  task automatic stop_release();
    int saved;
    saved = release_percent;
    release_percent = 100;
    stop_request = 1;
    wait (!auto_release);
    @(negedge clk);
    release_percent = saved;
  endtask

  // beats on the ingress interface that start a TLP in every half
  int two_start_beats = 0;

  always @(negedge clk) begin
    if (rst_n && LANES > 1 && ing.valid == '1 && ing.sop == '1) two_start_beats++;
  end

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

  // TLPs back to back from any half, with idle halves between some of them
  task automatic test_stream(int count);
    tlp_t t;
    int need[3][2];
    vary_cfg = 1;
    auto_release = 1;
    for (int k = 0; k < count; k++) begin
      t = rand_tlp();
      case ($urandom_range(0, 9))
        5, 6, 7: idle_half();
        8: repeat (2) idle_half();
        9: repeat ($urandom_range(3, 6)) idle_half();
        default: ;
      endcase
      need = '{default: '{default: 0}};
      add_need(need, t);
      stream_credit(need);
      put_tlp(t);
    end
    idle_beat();
    vary_cfg  = 0;
    contained = 1'b0;
    stop_release();
    check(mismatch_tlps > count / 20, "too few length mismatches sent");
  endtask

  // every pair of types in one beat, a TLP of one half in the low half and any TLP from the
  // high half on
  task automatic test_pairs();
    tlp_t first;
    tlp_t second;
    int need[3][2];
    int starts_before;
    starts_before = two_start_beats;
    vary_cfg = 1;
    release_percent = 80;
    auto_release = 1;
    for (int i = 0; i < all_types.size(); i++) begin
      for (int j = 0; j < all_types.size(); j++) begin
        first  = one_half(rand_tlp(i));
        second = rand_tlp(j);
        need   = '{default: '{default: 0}};
        add_need(need, first);
        add_need(need, second);
        // two non-posted writes of 64 dwords would need more data credit than there is
        if (need[1][1] > total(1, 1)) begin
          second = one_half(second);
          need   = '{default: '{default: 0}};
          add_need(need, first);
          add_need(need, second);
        end
        stream_credit(need);
        while (fill != LANES) idle_half();
        put_tlp(first);
        put_tlp(second);
      end
    end
    idle_beat();
    vary_cfg  = 0;
    contained = 1'b0;
    stop_release();
    repeat (LATENCY + 1) @(negedge clk);
    if (LANES > 1) begin
      check(two_start_beats - starts_before == all_types.size() * all_types.size(), $sformatf(
            "%0d beats with two starts for %0d pairs", two_start_beats - starts_before,
            all_types.size() * all_types.size()));
    end
  endtask

  // One-half TLPs of the three credit types at one per half, with every source releasing
  // up to three headers a cycle. Once running, the controller never waits for credit.
  task automatic test_credit_rate();
    tlp_t t;
    int need[3][2];
    int waits_before;
    int starts_before;
    logic [7:0] kinds[3] = '{8'h40, 8'h00, 8'h4A};
    waits_before = 0;
    starts_before = 0;
    release_percent = 100;
    auto_release = 1;
    for (int k = 0; k < 4000; k++) begin
      if (k == 200) begin
        waits_before  = credit_waits;
        starts_before = two_start_beats;
      end
      t = '{
          ft: kinds[$urandom_range(0, 2)],
          addr: {32'h0, 20'($urandom), 12'h000},
          length: 10'($urandom_range(1, 12)),
          first_be: 4'hF,
          last_be: 4'hF,
          ep: 0,
          extra_dw: 0,
          pfx_valid: 0,
          pfx: 0
      };
      if (t.length == 1) t.last_be = 4'h0;
      need = '{default: '{default: 0}};
      add_need(need, t);
      stream_credit(need);
      put_tlp(t);
    end
    idle_beat();
    repeat (LATENCY + 1) @(negedge clk);
    check(credit_waits == waits_before, $sformatf(
          "the controller waited %0d halves for credit at one TLP per half",
          credit_waits - waits_before));
    if (LANES > 1) begin
      check(two_start_beats - starts_before >= 1890, $sformatf(
            "%0d beats with two starts of 1,900", two_start_beats - starts_before));
    end
    stop_release();
  endtask

  // Link drop at every beat of a six-half write and right after it, from either half. A
  // write that starts in the high half has a one-half write in the low half of its beat.
  task automatic test_link();
    tlp_t t;
    tlp_t short_write;
    int need[3][2];
    int id;
    int short_id;
    int halves;
    int last_beat;
    int h;
    settle_credits();
    check_full_credit("after reset");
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
    short_write = '{
        ft: 8'h40,
        addr: 64'h1000,
        length: 10'd4,
        first_be: 4'hF,
        last_be: 4'hF,
        ep: 0,
        extra_dw: 0,
        pfx_valid: 0,
        pfx: 0
    };
    halves = halves_of(t);
    for (int start = 0; start < LANES; start++) begin
      last_beat = (start + halves - 1) / LANES;
      for (int down = 0; down <= last_beat + 1; down++) begin
        need = '{default: '{default: 0}};
        add_need(need, t);
        add_need(need, short_write);
        while (!has_credit(need)) begin
          release_all();
          @(negedge clk);
        end
        id = new_tlp(t);
        short_id = (start > 0) ? new_tlp(short_write) : -1;
        fill = LANES;
        for (int beat = 0; beat <= down && beat <= last_beat; beat++) begin
          new_beat();
          if (beat == down) cfg_own.link_up = 1'b0;
          for (int lane = 0; lane < LANES; lane++) begin
            h = beat * LANES + lane - start;
            if (h == -1) drive_half(lane, short_id, 0, beat < down);
            else if (h >= 0 && h < halves) drive_half(lane, id, h, beat < down);
          end
          // the open write closes in the low half of the first beat sampled with the link down
          if (beat == down && down > 0) begin
            expect_q[slot(cycle + LATENCY, 0)] = '{
                tlp: -1,
                sop: 0,
                eop: 1,
                length_bad: 1,
                data: '0,
                dw_count: DW_CNT_W'(BEAT_DW)
            };
          end
        end
        // a drop right after the last half leaves the write whole
        if (down > last_beat) begin
          new_beat();
          cfg_own.link_up = 1'b0;
        end
        // halves sent while the link is down are ignored
        repeat (3) begin
          new_beat();
          rx_valid = '1;
          rx_sop   = '0;
        end
        idle_beat();
        cfg_own.link_up = 1'b1;
        for (int k = 0; k < 3; k++) given[k] = spent[k];
        // a held buffer is still owed; only the free space comes back at link up
        repeat (4) @(negedge clk);
        check(given[0][0] - spent[0][0] == total(0, 0) - (spent[0][0] - released[0][0]),
              $sformatf("free header credit at link up %0d", given[0][0] - spent[0][0]));
        settle_credits();
        check_full_credit("after link up");
        send(short_write);
      end
    end
  endtask

  // one posted header and one data credit back per cycle, so the bridge returns in every cycle
  task automatic trickle();
    clear_release();
    if (spent[0][0] > released[0][0]) begin
      rel_xlat.p_hdr = 2'd1;
      released[0][0]++;
    end
    if (spent[0][1] > released[0][1]) begin
      rel_xlat.p_data = 7'd1;
      released[0][1]++;
    end
    @(negedge clk);
    clear_release();
  endtask

  // The link drops while credit goes back in every cycle, so the return made in the last cycle
  // with the link up is due on the pins in the first cycle with it down. Then the link comes
  // back in a cycle U, whose return is due in U + 1, and falls again in U + 1.
  task automatic test_link_return();
    tlp_t t;
    t = '{
        ft: 8'h40,
        addr: 64'h4000,
        length: 10'd16,
        first_be: 4'hF,
        last_be: 4'hF,
        ep: 0,
        extra_dw: 0,
        pfx_valid: 0,
        pfx: 0
    };
    settle_credits();
    for (int drop = 3; drop < 7; drop++) begin
      repeat (10) begin
        wait_credit(t);
        send(t);
      end
      for (int step = 0; step < drop; step++) trickle();
      check(returning, $sformatf("no return on the pins before the drop at step %0d", drop));
      cfg_own.link_up = 1'b0;
      repeat (30) trickle();
      cfg_own.link_up = 1'b1;
      for (int k = 0; k < 3; k++) given[k] = spent[k];
      settle_credits();
      check_full_credit($sformatf("after the drop at step %0d", drop));
    end

    for (int flap = 0; flap < 2; flap++) begin
      repeat (4) begin
        wait_credit(t);
        send(t);
      end
      cfg_own.link_up = 1'b0;
      repeat (20) @(negedge clk);
      cfg_own.link_up = 1'b1;
      for (int k = 0; k < 3; k++) given[k] = spent[k];
      @(negedge clk);
      if (flap == 1) cfg_own.link_up = 1'b0;
      @(negedge clk);
      if (flap == 0) begin
        check(returning, "no return in the cycle after the link came up");
      end else begin
        cfg_own.link_up = 1'b1;
        for (int k = 0; k < 3; k++) given[k] = spent[k];
      end
      settle_credits();
      check_full_credit($sformatf("after flap %0d", flap));
    end
  endtask

  // The reset falls while credit goes back in every cycle, so a return is due on the pins in
  // the first reset cycle. The link stays up throughout, and the controller model starts
  // again from nothing, as the bridge does.
  task automatic test_reset_return();
    tlp_t t;
    int cycles_before;
    t = '{
        ft: 8'h40,
        addr: 64'h5000,
        length: 10'd16,
        first_be: 4'hF,
        last_be: 4'hF,
        ep: 0,
        extra_dw: 0,
        pfx_valid: 0,
        pfx: 0
    };
    settle_credits();
    for (int length = 1; length <= 4; length++) begin
      repeat (10) begin
        wait_credit(t);
        send(t);
      end
      for (int step = 0; step < length + 2; step++) trickle();
      check(returning, $sformatf("no return on the pins before the reset of %0d cycles", length));

      // A nonblocking assignment, so that the falling-edge monitor sees the reset only from
      // the next falling edge. It would otherwise race the update of the credit outputs.
      cycles_before = reset_cycles;
      rst_n <= 1'b0;
      repeat (length) @(negedge clk);
      check(reset_cycles - cycles_before == length, $sformatf(
            "%0d reset cycles checked, expected %0d", reset_cycles - cycles_before, length));
      given = '{default: '{default: 0}};
      spent = '{default: '{default: 0}};
      released = '{default: '{default: 0}};
      rst_n <= 1'b1;

      settle_credits();
      check_full_credit($sformatf("after a reset of %0d cycles", length));
      wait_credit(t);
      send(t);
    end
  endtask

  // a tracked write frees its P header only when both the FP entry and the descriptor left
  task automatic pulse(logic [LANES-1:0] fp_left, logic [LANES-1:0] descriptor_left);
    trk_fp_left = fp_left;
    desc_left   = descriptor_left;
    @(negedge clk);
    trk_fp_left = '0;
    desc_left   = '0;
  endtask

  task automatic expect_tracked(int start_count, int count);
    repeat (4) @(negedge clk);
    check(given[0][0] == start_count + count, $sformatf(
          "tracked release %0d, expected %0d", given[0][0] - start_count, count));
  endtask

  task automatic test_tracked();
    int   start_count;
    int   fp_total;
    int   desc_total;
    logic [LANES-1:0] fp;
    logic [LANES-1:0] descriptor;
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

    // pulses in any mix of lanes, each stream on its own
    repeat (12) send(t);
    released[0][0] += 12;
    settle_credits();
    start_count = given[0][0];
    fp_total = 0;
    desc_total = 0;
    while (fp_total < 12 || desc_total < 12) begin
      fp = '0;
      descriptor = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (fp_total < 12 && $urandom_range(0, 2) != 0) begin
          fp[lane] = 1'b1;
          fp_total++;
        end
        if (desc_total < 12 && $urandom_range(0, 2) != 0) begin
          descriptor[lane] = 1'b1;
          desc_total++;
        end
      end
      pulse(fp, descriptor);
      expect_tracked(start_count, (fp_total < desc_total) ? fp_total : desc_total);
    end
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
    epoch_parity = '0;
    track_enable = '1;
    clear_release();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // a TLP in the first cycle after reset goes through once its credit has arrived
    send('{ft: 8'h40, addr: 64'h2000, length: 10'd1, first_be: 4'hF, last_be: 4'h0, ep: 0,
         extra_dw: 0, pfx_valid: 0, pfx: 0});

    // completions carry half of the prefixes in the prefix tests
    if (name == "prefix" || name == "stream_prefix") begin
      pfx_percent = 70;
      all_types = new[all_types.size() + 6] (all_types);
      for (int i = 1; i <= 6; i++) all_types[all_types.size()-i] = (i % 2) ? 8'h4A : 8'h0A;
    end

    case (name)
      "decode", "prefix": test_decode();
      "stream", "stream_prefix": test_stream(X16_EN ? 3000 : 1500);
      "pairs": test_pairs();
      "credit_rate": test_credit_rate();
      "link": test_link();
      "link_return": test_link_return();
      "reset_return": test_reset_return();
      "tracked": test_tracked();
      default: check(0, $sformatf("unknown test %s", name));
    endcase
    settle_credits();
    check_full_credit("at the end");
    check(expect_q.size() == 0, "expected halves left over");
    $display("%0d checks", checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
