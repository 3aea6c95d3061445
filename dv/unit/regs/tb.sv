// Unit testbench for the register block, doorbells, MSI-X, errors and local completions
module tb
  import nk_pkg::*;
#(
    parameter bit X16_EN = 1'b0
);
  localparam int unsigned LANES = X16_EN ? 2 : 1;
  localparam int unsigned CHANNELS = NUM_SIDES * LANES;

  import "DPI-C" function int unsigned nk_hdr(input string name);
  import "DPI-C" function int unsigned nk_hdr_at(
    input string name,
    input int index
  );
  import "DPI-C" function int unsigned nk_hdr_missing();

  localparam int H = 0;
  localparam int C = 1;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam logic [15:0] BDF_H = 16'h0100;
  localparam logic [15:0] BDF_C = 16'h2300;

  logic clk;
  logic rst_n;
  int errors;
  string test_name;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // stimulus and connections
  cfg_side_t cfg_h;
  cfg_side_t cfg_c;
  cnt_event_t [LANES-1:0] cnt_h;
  cnt_event_t [LANES-1:0] cnt_c;
  err_event_t regs_err;
  err_event_t [NUM_ERR_SRC-1:0][LANES-1:0] tb_events;
  err_event_t [NUM_ERR_SRC-1:0][LANES-1:0] events;
  logic [NUM_SIDES-1:0] contained;
  logic [NUM_SIDES-1:0] flush_busy;
  logic lreq_contained;
  logic lreq_flush_busy;
  logic [NUM_IRQ_SRC-1:0] irq_err_h;
  logic [NUM_IRQ_SRC-1:0] irq_err_c;
  logic [NUM_IRQ_SRC-1:0] irq_trk;
  logic [NUM_DOORBELL-1:0] db_irq_h;
  logic [NUM_DOORBELL-1:0] db_irq_c;
  logic h_err_cor;
  logic h_err_nonfatal;
  logic h_err_fatal;
  logic c_err_cor;
  logic c_err_nonfatal;
  logic c_err_fatal;
  cr_rel_t cr_lreq_h;
  logic [NUM_SIDES-1:0] lp_drop_log;
  logic [NUM_SIDES-1:0] lp_drop_msg;

  always_comb begin
    events = tb_events;
    events[ERR_SRC_REGS][0] = regs_err;
  end

  nk_reg_if #(.LANES(LANES)) reg_h ();
  nk_reg_if #(.LANES(LANES)) reg_c ();
  nk_csr_if #(.LANES(LANES)) csr_xlat_h ();
  nk_csr_if #(.LANES(LANES)) csr_xlat_c ();
  nk_csr_if #(.LANES(LANES)) csr_npt_h ();
  nk_csr_if #(.LANES(LANES)) csr_npt_c ();
  nk_csr_if #(.LANES(LANES)) csr_err ();
  nk_csr_if #(.LANES(LANES)) csr_trk ();
  nk_csr_if #(.LANES(LANES)) csr_db_h ();
  nk_csr_if #(.LANES(LANES)) csr_db_c ();
  nk_csr_if #(.LANES(LANES)) csr_msix_h ();
  nk_csr_if #(.LANES(LANES)) csr_msix_c ();
  nk_qwr_if lp_h ();
  nk_qwr_if lp_c ();
  nk_lreq_if #(.LANES(LANES)) lreq_h ();
  nk_tmo_if tmo_h ();
  nk_lcwr_if lc_h ();
  nk_refuse_if refuse_h ();

  // units under test, wired as at the top level
  nk_regs #(
      .TRACKER_EN(1'b1),
      .SEGMENT_EN(1'b1),
      .LANES(LANES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .reg_h(reg_h),
      .reg_c(reg_c),
      .cfg_h(cfg_h),
      .cfg_c(cfg_c),
      .cnt_h(cnt_h),
      .cnt_c(cnt_c),
      .lp_drop_log(lp_drop_log),
      .lp_drop_msg(lp_drop_msg),
      .csr_xlat_h(csr_xlat_h),
      .csr_xlat_c(csr_xlat_c),
      .csr_npt_h(csr_npt_h),
      .csr_npt_c(csr_npt_c),
      .csr_err(csr_err),
      .csr_trk(csr_trk),
      .csr_db_h(csr_db_h),
      .csr_db_c(csr_db_c),
      .csr_msix_h(csr_msix_h),
      .csr_msix_c(csr_msix_c),
      .err(regs_err)
  );

  nk_doorbell #(
      .SIDE(SIDE_H),
      .LANES(LANES)
  ) u_db_h (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr_db_h),
      .db_irq(db_irq_h)
  );

  nk_doorbell #(
      .SIDE(SIDE_C),
      .LANES(LANES)
  ) u_db_c (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr_db_c),
      .db_irq(db_irq_c)
  );

  nk_msix #(
      .SIDE(SIDE_H),
      .LANES(LANES)
  ) u_msix_h (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr_msix_h),
      .cfg_own(cfg_h),
      .irq(irq_trk | irq_err_h),
      .db_irq(db_irq_h),
      .lp(lp_h)
  );

  nk_msix #(
      .SIDE(SIDE_C),
      .LANES(LANES)
  ) u_msix_c (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr_msix_c),
      .cfg_own(cfg_c),
      .irq(irq_err_c),
      .db_irq(db_irq_c),
      .lp(lp_c)
  );

  nk_err #(
      .LANES(LANES)
  ) u_err (
      .clk(clk),
      .rst_n(rst_n),
      .events(events),
      .csr(csr_err),
      .cfg_h(cfg_h),
      .cfg_c(cfg_c),
      .flush_busy(flush_busy),
      .contained(contained),
      .irq_h(irq_err_h),
      .irq_c(irq_err_c),
      .h_err_cor(h_err_cor),
      .h_err_nonfatal(h_err_nonfatal),
      .h_err_fatal(h_err_fatal),
      .c_err_cor(c_err_cor),
      .c_err_nonfatal(c_err_nonfatal),
      .c_err_fatal(c_err_fatal)
  );

  nk_local_req #(
      .LANES(LANES)
  ) u_lreq_h (
      .clk(clk),
      .rst_n(rst_n),
      .lreq(lreq_h),
      .reg_rdata(reg_h.rdata),
      .tmo(tmo_h),
      .refuse(refuse_h),
      .contained(lreq_contained),
      .cfg_own(cfg_h),
      .lc(lc_h),
      .cr_rel(cr_lreq_h),
      .flush_busy(lreq_flush_busy)
  );

  // stand-ins for the other register owners
  regs_stub_owner #(
      .BLOCK(8'h41),
      .LANES(LANES)
  ) u_stub_xlat_h (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr_xlat_h)
  );

  regs_stub_owner #(
      .BLOCK(8'h42),
      .LANES(LANES)
  ) u_stub_xlat_c (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr_xlat_c)
  );

  regs_stub_owner #(
      .BLOCK(8'h43),
      .LANES(LANES)
  ) u_stub_npt_h (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr_npt_h)
  );

  regs_stub_owner #(
      .BLOCK(8'h44),
      .LANES(LANES)
  ) u_stub_npt_c (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr_npt_c)
  );

  regs_stub_owner #(
      .BLOCK(8'h45),
      .LANES(LANES)
  ) u_stub_trk (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr_trk)
  );

  // the build without tracker and segment table, register block alone
  nk_reg_if #(.LANES(LANES)) lite_reg_h ();
  nk_reg_if #(.LANES(LANES)) lite_reg_c ();
  nk_csr_if #(.LANES(LANES)) lite_csr_xlat_h ();
  nk_csr_if #(.LANES(LANES)) lite_csr_xlat_c ();
  nk_csr_if #(.LANES(LANES)) lite_csr_npt_h ();
  nk_csr_if #(.LANES(LANES)) lite_csr_npt_c ();
  nk_csr_if #(.LANES(LANES)) lite_csr_err ();
  nk_csr_if #(.LANES(LANES)) lite_csr_trk ();
  nk_csr_if #(.LANES(LANES)) lite_csr_db_h ();
  nk_csr_if #(.LANES(LANES)) lite_csr_db_c ();
  nk_csr_if #(.LANES(LANES)) lite_csr_msix_h ();
  nk_csr_if #(.LANES(LANES)) lite_csr_msix_c ();
  err_event_t lite_err;

  nk_regs #(
      .TRACKER_EN(1'b0),
      .SEGMENT_EN(1'b0),
      .LANES(LANES)
  ) u_regs_lite (
      .clk(clk),
      .rst_n(rst_n),
      .reg_h(lite_reg_h),
      .reg_c(lite_reg_c),
      .cfg_h(cfg_h),
      .cfg_c(cfg_c),
      .cnt_h(cnt_h),
      .cnt_c(cnt_c),
      .lp_drop_log(lp_drop_log),
      .lp_drop_msg(lp_drop_msg),
      .csr_xlat_h(lite_csr_xlat_h),
      .csr_xlat_c(lite_csr_xlat_c),
      .csr_npt_h(lite_csr_npt_h),
      .csr_npt_c(lite_csr_npt_c),
      .csr_err(lite_csr_err),
      .csr_trk(lite_csr_trk),
      .csr_db_h(lite_csr_db_h),
      .csr_db_c(lite_csr_db_c),
      .csr_msix_h(lite_csr_msix_h),
      .csr_msix_c(lite_csr_msix_c),
      .err(lite_err)
  );

  // the top level ties the missing tracker's read data to zero
  assign lite_csr_trk.rdata = '0;

  regs_stub_owner #(
      .BLOCK(8'h51),
      .LANES(LANES)
  ) u_lite_xlat_h (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (lite_csr_xlat_h)
  );
  regs_stub_owner #(
      .BLOCK(8'h52),
      .LANES(LANES)
  ) u_lite_xlat_c (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (lite_csr_xlat_c)
  );
  regs_stub_owner #(
      .BLOCK(8'h53),
      .LANES(LANES)
  ) u_lite_npt_h (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (lite_csr_npt_h)
  );
  regs_stub_owner #(
      .BLOCK(8'h54),
      .LANES(LANES)
  ) u_lite_npt_c (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (lite_csr_npt_c)
  );
  regs_stub_owner #(
      .BLOCK(8'h56),
      .LANES(LANES)
  ) u_lite_err (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (lite_csr_err)
  );
  regs_stub_owner #(
      .BLOCK(8'h57),
      .LANES(LANES)
  ) u_lite_db_h (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (lite_csr_db_h)
  );
  regs_stub_owner #(
      .BLOCK(8'h58),
      .LANES(LANES)
  ) u_lite_db_c (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (lite_csr_db_c)
  );
  regs_stub_owner #(
      .BLOCK(8'h59),
      .LANES(LANES)
  ) u_lite_msix_h (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (lite_csr_msix_h)
  );
  regs_stub_owner #(
      .BLOCK(8'h5A),
      .LANES(LANES)
  ) u_lite_msix_c (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (lite_csr_msix_c)
  );

  int unsigned lite_trk_requests;

  always_ff @(posedge clk) begin
    if (!rst_n) lite_trk_requests <= 0;
    else if (lite_csr_trk.req != '0) lite_trk_requests <= lite_trk_requests + 1;
  end

  // monitors
  logic [511:0] msg_h[$];
  logic [511:0] msg_c[$];
  logic [127:0] cpl_hdr[$];
  logic [63:0] cpl_data[$];
  logic [1:0] cpl_dw[$];
  int unsigned np_credits;
  int unsigned pulses[NUM_SIDES][3];
  int unsigned irq_error_count[NUM_SIDES];
  int unsigned irq_contain_count[NUM_SIDES];
  bit lp_h_ready;
  bit lp_c_ready;
  bit lc_ready;

  assign lp_h.ready = lp_h_ready;
  assign lp_c.ready = lp_c_ready;
  assign lc_h.ready = lc_ready;
  assign irq_trk = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (lp_h.valid[0] && lp_h.ready) begin
        msg_h.push_back(lp_h.data[0]);
        check(
            lp_h.sop[0] && lp_h.eop[0] && lp_h.dw_count[0] == 5'd5 && lp_h.payload_dw[0] == 11'd1 &&
                  !lp_h.bad[0] && !lp_h.tracked[0],
            "H MSI-X beat framing");
      end
      if (lp_c.valid[0] && lp_c.ready) begin
        msg_c.push_back(lp_c.data[0]);
        check(lp_c.sop[0] && lp_c.eop[0] && lp_c.dw_count[0] == 5'd5 && lp_c.payload_dw[0] == 11'd1,
              "C MSI-X beat framing");
      end
      if (lc_h.valid && lc_h.ready) begin
        cpl_hdr.push_back(lc_h.hdr);
        cpl_data.push_back(lc_h.data);
        cpl_dw.push_back(lc_h.data_dw);
      end
      np_credits += cr_lreq_h.np_hdr;
      pulses[H][0] += h_err_cor;
      pulses[H][1] += h_err_nonfatal;
      pulses[H][2] += h_err_fatal;
      pulses[C][0] += c_err_cor;
      pulses[C][1] += c_err_nonfatal;
      pulses[C][2] += c_err_fatal;
      irq_error_count[H] += irq_err_h[IRQ_ERROR];
      irq_error_count[C] += irq_err_c[IRQ_ERROR];
      irq_contain_count[H] += irq_err_h[IRQ_CONTAIN];
      irq_contain_count[C] += irq_err_c[IRQ_CONTAIN];
    end
  end

  task automatic clear_monitors();
    msg_h.delete();
    msg_c.delete();
    cpl_hdr.delete();
    cpl_data.delete();
    cpl_dw.delete();
    np_credits = 0;
    for (int s = 0; s < NUM_SIDES; s++) begin
      for (int k = 0; k < 3; k++) pulses[s][k] = 0;
      irq_error_count[s]   = 0;
      irq_contain_count[s] = 0;
    end
  endtask

  // register access, one cycle per call; both sides may go in the same cycle
  typedef struct {
    bit en;
    bit write;
    logic [15:0] offset;
    logic [7:0] strb;
    logic [63:0] wdata;
  } access_t;

  function automatic access_t dword_access(input bit write, input logic [15:0] offset,
                                           input logic [31:0] data);
    access_t a;
    a.en = 1'b1;
    a.write = write;
    a.offset = offset;
    a.strb = offset[2] ? 8'hF0 : 8'h0F;
    a.wdata = {data, data};
    return a;
  endfunction

  function automatic access_t no_access();
    access_t a;
    a.en = 1'b0;
    a.write = 1'b0;
    a.offset = '0;
    a.strb = '0;
    a.wdata = '0;
    return a;
  endfunction

  task automatic apply(input access_t a_h, input access_t a_c, output logic [63:0] rd_h,
                       output logic [63:0] rd_c, input bit lite = 1'b0);
    @(negedge clk);
    if (lite) begin
      lite_reg_h.valid[0] = a_h.en;
      lite_reg_h.write[0] = a_h.write;
      lite_reg_h.addr[0]  = a_h.offset[15:3];
      lite_reg_h.strb[0]  = a_h.strb;
      lite_reg_h.wdata[0] = a_h.wdata;
      lite_reg_c.valid[0] = a_c.en;
      lite_reg_c.write[0] = a_c.write;
      lite_reg_c.addr[0]  = a_c.offset[15:3];
      lite_reg_c.strb[0]  = a_c.strb;
      lite_reg_c.wdata[0] = a_c.wdata;
    end else begin
      reg_h.valid[0] = a_h.en;
      reg_h.write[0] = a_h.write;
      reg_h.addr[0]  = a_h.offset[15:3];
      reg_h.strb[0]  = a_h.strb;
      reg_h.wdata[0] = a_h.wdata;
      reg_c.valid[0] = a_c.en;
      reg_c.write[0] = a_c.write;
      reg_c.addr[0]  = a_c.offset[15:3];
      reg_c.strb[0]  = a_c.strb;
      reg_c.wdata[0] = a_c.wdata;
    end
    @(negedge clk);
    rd_h = lite ? lite_reg_h.rdata[0] : reg_h.rdata[0];
    rd_c = lite ? lite_reg_c.rdata[0] : reg_c.rdata[0];
    reg_h.valid[0] = 1'b0;
    reg_c.valid[0] = 1'b0;
    lite_reg_h.valid[0] = 1'b0;
    lite_reg_c.valid[0] = 1'b0;
  endtask

  task automatic write32(input int side, input logic [15:0] offset, input logic [31:0] data);
    logic [63:0] rd_h;
    logic [63:0] rd_c;
    if (side == H) apply(dword_access(1'b1, offset, data), no_access(), rd_h, rd_c);
    else apply(no_access(), dword_access(1'b1, offset, data), rd_h, rd_c);
  endtask

  task automatic read32(input int side, input logic [15:0] offset, output logic [31:0] data,
                        input bit lite = 1'b0);
    logic [63:0] rd_h;
    logic [63:0] rd_c;
    logic [63:0] rd;
    if (side == H) apply(dword_access(1'b0, offset, '0), no_access(), rd_h, rd_c, lite);
    else apply(no_access(), dword_access(1'b0, offset, '0), rd_h, rd_c, lite);
    rd   = (side == H) ? rd_h : rd_c;
    data = offset[2] ? rd[63:32] : rd[31:0];
  endtask

  task automatic expect32(input int side, input logic [15:0] offset, input logic [31:0] value,
                          input string what, input bit lite = 1'b0);
    logic [31:0] data;
    read32(side, offset, data, lite);
    check(data === value, $sformatf(
          "%s side %0d offset 0x%04h: read 0x%08h, expected 0x%08h", what, side, offset, data, value
          ));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // reset and initial settings
  task automatic set_defaults();
    lp_drop_log = '0;
    lp_drop_msg = '0;
    cfg_h = '0;
    cfg_c = '0;
    cfg_h.link_up = 1'b1;
    cfg_c.link_up = 1'b1;
    cfg_h.bdf = BDF_H;
    cfg_c.bdf = BDF_C;
    cfg_h.max_payload = 3'd1;
    cfg_c.max_payload = 3'd1;
    cfg_h.max_read_req = 3'd2;
    cfg_c.max_read_req = 3'd2;
    cfg_h.msix_en = 1'b1;
    cfg_c.msix_en = 1'b1;
    cnt_h = '0;
    cnt_c = '0;
    tb_events = '0;
    reg_h.valid = '0;
    reg_c.valid = '0;
    reg_h.write = '0;
    reg_c.write = '0;
    reg_h.addr = '0;
    reg_c.addr = '0;
    reg_h.strb = '0;
    reg_c.strb = '0;
    reg_h.wdata = '0;
    reg_c.wdata = '0;
    lite_reg_h.valid = '0;
    lite_reg_c.valid = '0;
    lite_reg_h.write = '0;
    lite_reg_c.write = '0;
    lite_reg_h.addr = '0;
    lite_reg_c.addr = '0;
    lite_reg_h.strb = '0;
    lite_reg_c.strb = '0;
    lite_reg_h.wdata = '0;
    lite_reg_c.wdata = '0;
    lreq_h.valid = '0;
    lreq_h.reg_read = '0;
    lreq_h.status = '0;
    lreq_h.hdr = '0;
    flush_busy = '0;
    lreq_contained = 1'b0;
    refuse_h.valid = 1'b0;
    refuse_h.hdr = '0;
    refuse_h.orig_req_id = '0;
    refuse_h.orig_tag = '0;
    tmo_h.valid = 1'b0;
    tmo_h.req_id = '0;
    tmo_h.tag = '0;
    tmo_h.tc = '0;
    tmo_h.attr = '0;
    tmo_h.byte_count = '0;
    tmo_h.lower_addr = '0;
    lp_h_ready = 1'b1;
    lp_c_ready = 1'b1;
    lc_ready = 1'b1;
  endtask

  task automatic do_reset(input int cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  `include "tb_checks.svh"
  `include "tb_checks_x16.svh"

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    set_defaults();
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset";
    do_reset();
    clear_monitors();
    case (test_name)
      "header": test_header();
      "reset": test_reset();
      "access": test_access();
      "banks": test_banks();
      "route": test_route();
      "counters": test_counters();
      "drop_counters": test_drop_counters();
      "first_pfx": test_first_pfx();
      "errors": test_errors();
      "error_irq": test_error_irq();
      "msix": test_msix();
      "msix_mask": test_msix_mask();
      "lreq": test_lreq();
      "contain_exit": test_contain_exit();
      "lreq_contain": test_lreq_contain();
      "random": test_random();
      "x16_order": test_x16_order();
      "x16_same_reg": test_x16_same_reg();
      "x16_spad_ring": test_x16_spad_ring();
      "x16_lreq": test_x16_lreq();
      "x16_errors": test_x16_errors();
      default: check(1'b0, {"unknown test ", test_name});
    endcase
    idle(4);
    if (nk_hdr_missing() != 0) check(1'b0, "header names missing from the lookup table");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches in %s", errors, test_name);
    $finish;
  end

endmodule
