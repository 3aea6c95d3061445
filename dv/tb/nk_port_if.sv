// Pins of one PCIe controller port of the bridge

// The testbench builds it with both halves in every build, so that one virtual interface
// type serves both. The bridge of the default build sees lane 0 alone.
interface nk_port_if
  import nk_pkg::*;
#(
    parameter int unsigned LANES = MAX_LANES
) (
    input logic clk
);

  logic link_up;

  // RX stream and credit return
  logic [LANES-1:0] rx_valid;
  logic [LANES-1:0] rx_sop;
  logic [LANES-1:0] rx_eop;
  logic [LANES*DATA_W-1:0] rx_data;
  logic [LANES*DW_CNT_W-1:0] rx_dw_count;
  logic [LANES-1:0] rx_prefix_valid;
  logic [LANES*PFX_W-1:0] rx_prefix;
  logic [CR_HDR_W-1:0] rx_cr_p_hdr;
  logic [CR_DATA_W-1:0] rx_cr_p_data;
  logic [CR_HDR_W-1:0] rx_cr_np_hdr;
  logic [CR_DATA_W-1:0] rx_cr_np_data;
  logic [CR_HDR_W-1:0] rx_cr_cpl_hdr;
  logic [CR_DATA_W-1:0] rx_cr_cpl_data;

  // TX stream and credits
  logic [LANES-1:0] tx_valid;
  logic [LANES-1:0] tx_sop;
  logic [LANES-1:0] tx_eop;
  logic [LANES*DATA_W-1:0] tx_data;
  logic [LANES*DW_CNT_W-1:0] tx_dw_count;
  logic [LANES-1:0] tx_nullify;
  logic [LANES-1:0] tx_prefix_valid;
  logic [LANES*PFX_W-1:0] tx_prefix;
  logic [CR_HDR_W-1:0] tx_cr_p_hdr;
  logic [CR_DATA_W-1:0] tx_cr_p_data;
  logic tx_cr_p_hdr_inf;
  logic tx_cr_p_data_inf;
  logic [CR_HDR_W-1:0] tx_cr_np_hdr;
  logic [CR_DATA_W-1:0] tx_cr_np_data;
  logic tx_cr_np_hdr_inf;
  logic tx_cr_np_data_inf;
  logic [CR_HDR_W-1:0] tx_cr_cpl_hdr;
  logic [CR_DATA_W-1:0] tx_cr_cpl_data;
  logic tx_cr_cpl_hdr_inf;
  logic tx_cr_cpl_data_inf;

  // configuration sideband
  logic [15:0] cfg_bdf;
  logic [2:0] cfg_max_payload;
  logic [2:0] cfg_max_read_req;
  logic cfg_bus_master_en;
  logic cfg_mem_space_en;
  logic [ADDR_W-1:0] cfg_reg_bar_base;
  logic cfg_msix_en;
  logic cfg_msix_fn_mask;

  // error events
  logic err_cor;
  logic err_nonfatal;
  logic err_fatal;

endinterface
