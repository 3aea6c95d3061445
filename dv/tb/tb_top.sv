// Top-level testbench: the bridge between two controller models
module tb_top
  import nk_pkg::*;
  import nk_tb_pkg::*;
#(
    parameter bit TRACKER_EN = 1'b1,
    parameter bit SEGMENT_EN = 1'b1,
    parameter bit X16_EN = 1'b0
);

  localparam int unsigned LANES = X16_EN ? 2 : 1;

  logic clk;
  initial clk = 1'b0;
  always #1 clk = ~clk;

  nk_sys_if sys (.clk(clk));
  nk_port_if h_port (.clk(clk));
  nk_port_if c_port (.clk(clk));

  initial sys.rst_n = 1'b0;

  nk_ntb_top #(
      .TRACKER_EN(TRACKER_EN),
      .SEGMENT_EN(SEGMENT_EN),
      .X16_EN(X16_EN)
  ) dut (
      .clk(clk),
      .rst_n(sys.rst_n),
      .h_link_up(h_port.link_up),
      .h_rx_valid(h_port.rx_valid[LANES-1:0]),
      .h_rx_sop(h_port.rx_sop[LANES-1:0]),
      .h_rx_eop(h_port.rx_eop[LANES-1:0]),
      .h_rx_data(h_port.rx_data[LANES*DATA_W-1:0]),
      .h_rx_dw_count(h_port.rx_dw_count[LANES*DW_CNT_W-1:0]),
      .h_rx_prefix_valid(h_port.rx_prefix_valid[LANES-1:0]),
      .h_rx_prefix(h_port.rx_prefix[LANES*PFX_W-1:0]),
      .h_rx_cr_p_hdr(h_port.rx_cr_p_hdr),
      .h_rx_cr_p_data(h_port.rx_cr_p_data),
      .h_rx_cr_np_hdr(h_port.rx_cr_np_hdr),
      .h_rx_cr_np_data(h_port.rx_cr_np_data),
      .h_rx_cr_cpl_hdr(h_port.rx_cr_cpl_hdr),
      .h_rx_cr_cpl_data(h_port.rx_cr_cpl_data),
      .h_tx_valid(h_port.tx_valid[LANES-1:0]),
      .h_tx_sop(h_port.tx_sop[LANES-1:0]),
      .h_tx_eop(h_port.tx_eop[LANES-1:0]),
      .h_tx_data(h_port.tx_data[LANES*DATA_W-1:0]),
      .h_tx_dw_count(h_port.tx_dw_count[LANES*DW_CNT_W-1:0]),
      .h_tx_nullify(h_port.tx_nullify[LANES-1:0]),
      .h_tx_prefix_valid(h_port.tx_prefix_valid[LANES-1:0]),
      .h_tx_prefix(h_port.tx_prefix[LANES*PFX_W-1:0]),
      .h_tx_cr_p_hdr(h_port.tx_cr_p_hdr),
      .h_tx_cr_p_data(h_port.tx_cr_p_data),
      .h_tx_cr_p_hdr_inf(h_port.tx_cr_p_hdr_inf),
      .h_tx_cr_p_data_inf(h_port.tx_cr_p_data_inf),
      .h_tx_cr_np_hdr(h_port.tx_cr_np_hdr),
      .h_tx_cr_np_data(h_port.tx_cr_np_data),
      .h_tx_cr_np_hdr_inf(h_port.tx_cr_np_hdr_inf),
      .h_tx_cr_np_data_inf(h_port.tx_cr_np_data_inf),
      .h_tx_cr_cpl_hdr(h_port.tx_cr_cpl_hdr),
      .h_tx_cr_cpl_data(h_port.tx_cr_cpl_data),
      .h_tx_cr_cpl_hdr_inf(h_port.tx_cr_cpl_hdr_inf),
      .h_tx_cr_cpl_data_inf(h_port.tx_cr_cpl_data_inf),
      .h_cfg_bdf(h_port.cfg_bdf),
      .h_cfg_max_payload(h_port.cfg_max_payload),
      .h_cfg_max_read_req(h_port.cfg_max_read_req),
      .h_cfg_bus_master_en(h_port.cfg_bus_master_en),
      .h_cfg_mem_space_en(h_port.cfg_mem_space_en),
      .h_cfg_reg_bar_base(h_port.cfg_reg_bar_base),
      .h_cfg_msix_en(h_port.cfg_msix_en),
      .h_cfg_msix_fn_mask(h_port.cfg_msix_fn_mask),
      .h_err_cor(h_port.err_cor),
      .h_err_nonfatal(h_port.err_nonfatal),
      .h_err_fatal(h_port.err_fatal),
      .c_link_up(c_port.link_up),
      .c_rx_valid(c_port.rx_valid[LANES-1:0]),
      .c_rx_sop(c_port.rx_sop[LANES-1:0]),
      .c_rx_eop(c_port.rx_eop[LANES-1:0]),
      .c_rx_data(c_port.rx_data[LANES*DATA_W-1:0]),
      .c_rx_dw_count(c_port.rx_dw_count[LANES*DW_CNT_W-1:0]),
      .c_rx_prefix_valid(c_port.rx_prefix_valid[LANES-1:0]),
      .c_rx_prefix(c_port.rx_prefix[LANES*PFX_W-1:0]),
      .c_rx_cr_p_hdr(c_port.rx_cr_p_hdr),
      .c_rx_cr_p_data(c_port.rx_cr_p_data),
      .c_rx_cr_np_hdr(c_port.rx_cr_np_hdr),
      .c_rx_cr_np_data(c_port.rx_cr_np_data),
      .c_rx_cr_cpl_hdr(c_port.rx_cr_cpl_hdr),
      .c_rx_cr_cpl_data(c_port.rx_cr_cpl_data),
      .c_tx_valid(c_port.tx_valid[LANES-1:0]),
      .c_tx_sop(c_port.tx_sop[LANES-1:0]),
      .c_tx_eop(c_port.tx_eop[LANES-1:0]),
      .c_tx_data(c_port.tx_data[LANES*DATA_W-1:0]),
      .c_tx_dw_count(c_port.tx_dw_count[LANES*DW_CNT_W-1:0]),
      .c_tx_nullify(c_port.tx_nullify[LANES-1:0]),
      .c_tx_prefix_valid(c_port.tx_prefix_valid[LANES-1:0]),
      .c_tx_prefix(c_port.tx_prefix[LANES*PFX_W-1:0]),
      .c_tx_cr_p_hdr(c_port.tx_cr_p_hdr),
      .c_tx_cr_p_data(c_port.tx_cr_p_data),
      .c_tx_cr_p_hdr_inf(c_port.tx_cr_p_hdr_inf),
      .c_tx_cr_p_data_inf(c_port.tx_cr_p_data_inf),
      .c_tx_cr_np_hdr(c_port.tx_cr_np_hdr),
      .c_tx_cr_np_data(c_port.tx_cr_np_data),
      .c_tx_cr_np_hdr_inf(c_port.tx_cr_np_hdr_inf),
      .c_tx_cr_np_data_inf(c_port.tx_cr_np_data_inf),
      .c_tx_cr_cpl_hdr(c_port.tx_cr_cpl_hdr),
      .c_tx_cr_cpl_data(c_port.tx_cr_cpl_data),
      .c_tx_cr_cpl_hdr_inf(c_port.tx_cr_cpl_hdr_inf),
      .c_tx_cr_cpl_data_inf(c_port.tx_cr_cpl_data_inf),
      .c_cfg_bdf(c_port.cfg_bdf),
      .c_cfg_max_payload(c_port.cfg_max_payload),
      .c_cfg_max_read_req(c_port.cfg_max_read_req),
      .c_cfg_bus_master_en(c_port.cfg_bus_master_en),
      .c_cfg_mem_space_en(c_port.cfg_mem_space_en),
      .c_cfg_reg_bar_base(c_port.cfg_reg_bar_base),
      .c_cfg_msix_en(c_port.cfg_msix_en),
      .c_cfg_msix_fn_mask(c_port.cfg_msix_fn_mask),
      .c_err_cor(c_port.err_cor),
      .c_err_nonfatal(c_port.err_nonfatal),
      .c_err_fatal(c_port.err_fatal)
  );

  // the high half of TX idles in the default build
  if (LANES < MAX_LANES) begin : g_idle_high
    assign h_port.tx_valid[MAX_LANES-1:LANES] = '0;
    assign h_port.tx_sop[MAX_LANES-1:LANES] = '0;
    assign h_port.tx_eop[MAX_LANES-1:LANES] = '0;
    assign h_port.tx_data[MAX_LANES*DATA_W-1:LANES*DATA_W] = '0;
    assign h_port.tx_dw_count[MAX_LANES*DW_CNT_W-1:LANES*DW_CNT_W] = '0;
    assign h_port.tx_nullify[MAX_LANES-1:LANES] = '0;
    assign h_port.tx_prefix_valid[MAX_LANES-1:LANES] = '0;
    assign h_port.tx_prefix[MAX_LANES*PFX_W-1:LANES*PFX_W] = '0;
    assign c_port.tx_valid[MAX_LANES-1:LANES] = '0;
    assign c_port.tx_sop[MAX_LANES-1:LANES] = '0;
    assign c_port.tx_eop[MAX_LANES-1:LANES] = '0;
    assign c_port.tx_data[MAX_LANES*DATA_W-1:LANES*DATA_W] = '0;
    assign c_port.tx_dw_count[MAX_LANES*DW_CNT_W-1:LANES*DW_CNT_W] = '0;
    assign c_port.tx_nullify[MAX_LANES-1:LANES] = '0;
    assign c_port.tx_prefix_valid[MAX_LANES-1:LANES] = '0;
    assign c_port.tx_prefix[MAX_LANES*PFX_W-1:LANES*PFX_W] = '0;
  end

  // Signature of every output in every cycle after reset. Two revisions that print the same
  // signature for a test behaved the same, cycle for cycle, at the pins.
  longint unsigned out_signature = 64'd0;
  longint unsigned out_cycles = 0;
  int unsigned out_unknown = 0;

  function automatic longint unsigned sig_mix(input longint unsigned signature,
                                              input logic [63:0] value);
    return {signature[58:0], signature[63:59]} ^ (value * 64'h9E37_79B9_7F4A_7C15) ^ 64'd1;
  endfunction

  task automatic sig_port(input bit side);
    logic [63:0] control;
    logic [LANES*DATA_W-1:0] data;
    logic [LANES*PFX_W-1:0] prefix;
    logic [LANES*DW_CNT_W-1:0] dw_count;
    logic [LANES-1:0] valid;
    if (side == 0) begin
      control = {h_port.rx_cr_p_hdr, h_port.rx_cr_np_hdr, h_port.rx_cr_cpl_hdr,
                 h_port.err_cor, h_port.err_nonfatal, h_port.err_fatal};
      valid = h_port.tx_valid[LANES-1:0];
      control = sig_mix(control, {h_port.rx_cr_p_data, h_port.rx_cr_np_data,
                                  h_port.rx_cr_cpl_data});
      control = sig_mix(control, {valid, h_port.tx_sop[LANES-1:0], h_port.tx_eop[LANES-1:0],
                                  h_port.tx_nullify[LANES-1:0],
                                  h_port.tx_prefix_valid[LANES-1:0]});
      data = h_port.tx_data[LANES*DATA_W-1:0];
      prefix = h_port.tx_prefix[LANES*PFX_W-1:0];
      dw_count = h_port.tx_dw_count[LANES*DW_CNT_W-1:0];
    end else begin
      control = {c_port.rx_cr_p_hdr, c_port.rx_cr_np_hdr, c_port.rx_cr_cpl_hdr,
                 c_port.err_cor, c_port.err_nonfatal, c_port.err_fatal};
      valid = c_port.tx_valid[LANES-1:0];
      control = sig_mix(control, {c_port.rx_cr_p_data, c_port.rx_cr_np_data,
                                  c_port.rx_cr_cpl_data});
      control = sig_mix(control, {valid, c_port.tx_sop[LANES-1:0], c_port.tx_eop[LANES-1:0],
                                  c_port.tx_nullify[LANES-1:0],
                                  c_port.tx_prefix_valid[LANES-1:0]});
      data = c_port.tx_data[LANES*DATA_W-1:0];
      prefix = c_port.tx_prefix[LANES*PFX_W-1:0];
      dw_count = c_port.tx_dw_count[LANES*DW_CNT_W-1:0];
    end
    if ($isunknown(control) || $isunknown(valid)) begin
      out_unknown++;
      return;
    end
    out_signature = sig_mix(out_signature, control);
    for (int lane = 0; lane < LANES; lane++) begin
      if (valid[lane]) begin
        for (int word = 0; word < DATA_W / 64; word++) begin
          if ($isunknown(data[lane*DATA_W+word*64+:64])) out_unknown++;
          else out_signature = sig_mix(out_signature, data[lane*DATA_W+word*64+:64]);
        end
        out_signature = sig_mix(out_signature, 64'(dw_count[lane*DW_CNT_W+:DW_CNT_W]));
        if (!$isunknown(prefix[lane*PFX_W+:PFX_W])) begin
          out_signature = sig_mix(out_signature, 64'(prefix[lane*PFX_W+:PFX_W]));
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (sys.rst_n === 1'b1) begin
      sig_port(0);
      sig_port(1);
      out_cycles++;
    end
  end

  final begin
    $display("output signature %016h over %0d cycles, %0d unknown", out_signature, out_cycles,
             out_unknown);
  end

  nk_port_checker #(
      .LANES(LANES)
  ) h_checker (
      .sys (sys),
      .port(h_port)
  );
  nk_port_checker #(
      .LANES(LANES)
  ) c_checker (
      .sys (sys),
      .port(c_port)
  );

  initial begin
    nk_env  env;
    nk_test test;
    string  name;
    string  build;
    if ($test$plusargs("VERBOSE")) nk_report::verbose = 1;
    env = new(sys, h_port, c_port, TRACKER_EN, SEGMENT_EN, LANES);

    // a missing or unknown name fails rather than running some other test
    if (!$value$plusargs("TEST=%s", name)) name = "";
    test = nk_tests_pkg::create(name, env);
    if (test == null) begin
      nk_report::error("tb_top", (name == "") ? "no +TEST given" : {"no test named ", name});
      nk_report::finish();
      $finish;
    end
    build = !TRACKER_EN ? "notrk" : !SEGMENT_EN ? "noseg" : "default";
    if (X16_EN) build = !TRACKER_EN ? "x16_notrk" : "x16";
    $display("test %s, %s build", name, build);
    env.start();
    test.run();
    test.finish();
    nk_report::finish();
    $finish;
  end

endmodule
