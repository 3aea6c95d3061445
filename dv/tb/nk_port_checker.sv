// Pin-level rules of one port that hold in every test
module nk_port_checker
  import nk_pkg::*;
#(
    parameter int unsigned LANES = 1
) (
    nk_sys_if  sys,
    nk_port_if port
);

  // reset: TX idle and no RX credit in every cycle with rst_n low, the first one and the
  // power-up cycles included
  a_tx_idle_in_reset :
  assert property (@(posedge sys.clk) sys.rst_n !== 1'b1 |->
      (port.tx_valid[LANES-1:0] === '0 && port.tx_prefix_valid[LANES-1:0] === '0))
  else
    nk_tb_pkg::nk_report::error($sformatf("%m"), $sformatf(
                                "tx_valid %b tx_prefix_valid %b with rst_n low at edge %0d",
                                $sampled(port.tx_valid[LANES-1:0]),
                                $sampled(port.tx_prefix_valid[LANES-1:0]), sys.cycle));
  a_no_credit_in_reset :
  assert property (@(posedge sys.clk) sys.rst_n !== 1'b1 |->
      (port.rx_cr_p_hdr === '0 && port.rx_cr_p_data === '0 && port.rx_cr_np_hdr === '0 &&
       port.rx_cr_np_data === '0 && port.rx_cr_cpl_hdr === '0 && port.rx_cr_cpl_data === '0))
  else
    nk_tb_pkg::nk_report::error(
        $sformatf("%m"), $sformatf(
        "RX credit returned with rst_n low at edge %0d (P %0d/%0d NP %0d/%0d CPL %0d/%0d)",
        sys.cycle, $sampled(port.rx_cr_p_hdr), $sampled(port.rx_cr_p_data), $sampled(port.rx_cr_np_hdr),
        $sampled(port.rx_cr_np_data), $sampled(port.rx_cr_cpl_hdr),
        $sampled(port.rx_cr_cpl_data)));

  // link down: no RX credit and TX idle from its first cycle on
  a_no_credit_link_down :
  assert property (@(posedge sys.clk) (sys.rst_n && !port.link_up) |->
      (port.rx_cr_p_hdr == 0 && port.rx_cr_p_data == 0 && port.rx_cr_np_hdr == 0 &&
       port.rx_cr_np_data == 0 && port.rx_cr_cpl_hdr == 0 && port.rx_cr_cpl_data == 0))
  else
    nk_tb_pkg::nk_report::error(
        $sformatf("%m"), $sformatf(
        "RX credit returned with link_up low at edge %0d (P %0d/%0d NP %0d/%0d CPL %0d/%0d)",
        sys.cycle, $sampled(port.rx_cr_p_hdr), $sampled(port.rx_cr_p_data), $sampled(port.rx_cr_np_hdr),
        $sampled(port.rx_cr_np_data), $sampled(port.rx_cr_cpl_hdr),
        $sampled(port.rx_cr_cpl_data)));
  a_tx_idle_link_down :
  assert property (@(posedge sys.clk) (sys.rst_n && !port.link_up) |->
      port.tx_valid[LANES-1:0] == '0)
  else
    nk_tb_pkg::nk_report::error($sformatf("%m"), $sformatf(
                                "tx_valid %b with link_up low at edge %0d",
                                $sampled(port.tx_valid[LANES-1:0]), sys.cycle));

  // TX stream, half by half
  for (genvar half = 0; half < LANES; half++) begin : g_half
    a_tx_known :
    assert property (@(posedge sys.clk) sys.rst_n |-> !$isunknown(port.tx_valid[half]));
    a_tx_flags_known :
    assert property (@(posedge sys.clk) (sys.rst_n && port.tx_valid[half]) |-> !$isunknown(
        {port.tx_sop[half], port.tx_eop[half], port.tx_nullify[half]}
    ));
    a_nullify_at_eop :
    assert property (@(posedge sys.clk) (sys.rst_n && port.tx_valid[half] && port.tx_nullify[half])
        |-> port.tx_eop[half]);
    a_dw_count :
    assert property (@(posedge sys.clk) (sys.rst_n && port.tx_valid[half] && port.tx_eop[half]) |->
        (port.tx_dw_count[DW_CNT_W*half+:DW_CNT_W] >= 1 && port.tx_dw_count[DW_CNT_W*half+:DW_CNT_W] <= 16));
  end

  // error pulses and credit returns are never unknown out of reset
  a_err_known :
  assert property (@(posedge sys.clk) sys.rst_n |-> !$isunknown(
      {port.err_cor, port.err_nonfatal, port.err_fatal}
  ));
  a_credit_known :
  assert property (@(posedge sys.clk) sys.rst_n |-> !$isunknown(
      {
        port.rx_cr_p_hdr,
        port.rx_cr_p_data,
        port.rx_cr_np_hdr,
        port.rx_cr_np_data,
        port.rx_cr_cpl_hdr,
        port.rx_cr_cpl_data
      }
  ));

endmodule
