// Shell of the synthesized netlist for gate-level runs of the top-level testbench
module nk_ntb_top
  import nk_pkg::*;
#(
    parameter bit TRACKER_EN = 1'b1,
    parameter bit SEGMENT_EN = 1'b1,
    parameter bit X16_EN = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic h_link_up,
    // H RX stream
    input logic h_rx_valid,
    input logic h_rx_sop,
    input logic h_rx_eop,
    input logic [DATA_W-1:0] h_rx_data,
    input logic [DW_CNT_W-1:0] h_rx_dw_count,
    input logic h_rx_prefix_valid,
    input logic [PFX_W-1:0] h_rx_prefix,
    // H RX credit return
    output logic [CR_HDR_W-1:0] h_rx_cr_p_hdr,
    output logic [CR_DATA_W-1:0] h_rx_cr_p_data,
    output logic [CR_HDR_W-1:0] h_rx_cr_np_hdr,
    output logic [CR_DATA_W-1:0] h_rx_cr_np_data,
    output logic [CR_HDR_W-1:0] h_rx_cr_cpl_hdr,
    output logic [CR_DATA_W-1:0] h_rx_cr_cpl_data,
    // H TX stream
    output logic h_tx_valid,
    output logic h_tx_sop,
    output logic h_tx_eop,
    output logic [DATA_W-1:0] h_tx_data,
    output logic [DW_CNT_W-1:0] h_tx_dw_count,
    output logic h_tx_nullify,
    output logic h_tx_prefix_valid,
    output logic [PFX_W-1:0] h_tx_prefix,
    // H TX credits
    input logic [CR_HDR_W-1:0] h_tx_cr_p_hdr,
    input logic [CR_DATA_W-1:0] h_tx_cr_p_data,
    input logic h_tx_cr_p_hdr_inf,
    input logic h_tx_cr_p_data_inf,
    input logic [CR_HDR_W-1:0] h_tx_cr_np_hdr,
    input logic [CR_DATA_W-1:0] h_tx_cr_np_data,
    input logic h_tx_cr_np_hdr_inf,
    input logic h_tx_cr_np_data_inf,
    input logic [CR_HDR_W-1:0] h_tx_cr_cpl_hdr,
    input logic [CR_DATA_W-1:0] h_tx_cr_cpl_data,
    input logic h_tx_cr_cpl_hdr_inf,
    input logic h_tx_cr_cpl_data_inf,
    // H configuration sideband
    input logic [15:0] h_cfg_bdf,
    input logic [2:0] h_cfg_max_payload,
    input logic [2:0] h_cfg_max_read_req,
    input logic h_cfg_bus_master_en,
    input logic h_cfg_mem_space_en,
    input logic [ADDR_W-1:0] h_cfg_reg_bar_base,
    input logic h_cfg_msix_en,
    input logic h_cfg_msix_fn_mask,
    // H error events
    output logic h_err_cor,
    output logic h_err_nonfatal,
    output logic h_err_fatal,
    input logic c_link_up,
    // C RX stream
    input logic c_rx_valid,
    input logic c_rx_sop,
    input logic c_rx_eop,
    input logic [DATA_W-1:0] c_rx_data,
    input logic [DW_CNT_W-1:0] c_rx_dw_count,
    input logic c_rx_prefix_valid,
    input logic [PFX_W-1:0] c_rx_prefix,
    // C RX credit return
    output logic [CR_HDR_W-1:0] c_rx_cr_p_hdr,
    output logic [CR_DATA_W-1:0] c_rx_cr_p_data,
    output logic [CR_HDR_W-1:0] c_rx_cr_np_hdr,
    output logic [CR_DATA_W-1:0] c_rx_cr_np_data,
    output logic [CR_HDR_W-1:0] c_rx_cr_cpl_hdr,
    output logic [CR_DATA_W-1:0] c_rx_cr_cpl_data,
    // C TX stream
    output logic c_tx_valid,
    output logic c_tx_sop,
    output logic c_tx_eop,
    output logic [DATA_W-1:0] c_tx_data,
    output logic [DW_CNT_W-1:0] c_tx_dw_count,
    output logic c_tx_nullify,
    output logic c_tx_prefix_valid,
    output logic [PFX_W-1:0] c_tx_prefix,
    // C TX credits
    input logic [CR_HDR_W-1:0] c_tx_cr_p_hdr,
    input logic [CR_DATA_W-1:0] c_tx_cr_p_data,
    input logic c_tx_cr_p_hdr_inf,
    input logic c_tx_cr_p_data_inf,
    input logic [CR_HDR_W-1:0] c_tx_cr_np_hdr,
    input logic [CR_DATA_W-1:0] c_tx_cr_np_data,
    input logic c_tx_cr_np_hdr_inf,
    input logic c_tx_cr_np_data_inf,
    input logic [CR_HDR_W-1:0] c_tx_cr_cpl_hdr,
    input logic [CR_DATA_W-1:0] c_tx_cr_cpl_data,
    input logic c_tx_cr_cpl_hdr_inf,
    input logic c_tx_cr_cpl_data_inf,
    // C configuration sideband
    input logic [15:0] c_cfg_bdf,
    input logic [2:0] c_cfg_max_payload,
    input logic [2:0] c_cfg_max_read_req,
    input logic c_cfg_bus_master_en,
    input logic c_cfg_mem_space_en,
    input logic [ADDR_W-1:0] c_cfg_reg_bar_base,
    input logic c_cfg_msix_en,
    input logic c_cfg_msix_fn_mask,
    // C error events
    output logic c_err_cor,
    output logic c_err_nonfatal,
    output logic c_err_fatal
);

  // The netlist is the default build, so any other choice of the testbench is refused.
  initial begin
    if (TRACKER_EN != 1'b1 || SEGMENT_EN != 1'b1 || X16_EN != 1'b0)
      $fatal(1, "the gate-level netlist is the default build only");
  end

  nk_ntb_top_gates u_gates (.*);

  // control outputs known after reset
  nk_gls_xcheck #(
      .SIDE("H")
  ) u_xcheck_h (
      .clk(clk),
      .rst_n(rst_n),
      .tx_valid(h_tx_valid),
      .tx_sop(h_tx_sop),
      .tx_eop(h_tx_eop),
      .tx_nullify(h_tx_nullify),
      .tx_prefix_valid(h_tx_prefix_valid),
      .rx_cr_p_hdr(h_rx_cr_p_hdr),
      .rx_cr_p_data(h_rx_cr_p_data),
      .rx_cr_np_hdr(h_rx_cr_np_hdr),
      .rx_cr_np_data(h_rx_cr_np_data),
      .rx_cr_cpl_hdr(h_rx_cr_cpl_hdr),
      .rx_cr_cpl_data(h_rx_cr_cpl_data),
      .err_cor(h_err_cor),
      .err_nonfatal(h_err_nonfatal),
      .err_fatal(h_err_fatal)
  );

  nk_gls_xcheck #(
      .SIDE("C")
  ) u_xcheck_c (
      .clk(clk),
      .rst_n(rst_n),
      .tx_valid(c_tx_valid),
      .tx_sop(c_tx_sop),
      .tx_eop(c_tx_eop),
      .tx_nullify(c_tx_nullify),
      .tx_prefix_valid(c_tx_prefix_valid),
      .rx_cr_p_hdr(c_rx_cr_p_hdr),
      .rx_cr_p_data(c_rx_cr_p_data),
      .rx_cr_np_hdr(c_rx_cr_np_hdr),
      .rx_cr_np_data(c_rx_cr_np_data),
      .rx_cr_cpl_hdr(c_rx_cr_cpl_hdr),
      .rx_cr_cpl_data(c_rx_cr_cpl_data),
      .err_cor(c_err_cor),
      .err_nonfatal(c_err_nonfatal),
      .err_fatal(c_err_fatal)
  );

endmodule
