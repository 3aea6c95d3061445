// TX framing of one port. It keeps the P, NP and CPL header and data credits that the
// controller grants, charges each TLP at its first beat and tells the egress arbiter what
// is left after every charge so far, so grants in back-to-back cycles never overdraw. For
// data credits it gives the count of the next cycle, and the arbiter takes off the charge
// of the TLP it grants in this cycle and keeps the rest in a register. A TLP sent with
// nullify gets its charge back, because the controller returns nothing for it. Granted and
// restored data credits count from the cycle after. Link down clears the credits, and TX
// stays idle until the link is up and a TLP starts.
module nk_tx_frame
  import nk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_up,
    nk_tx_if.frame tx,
    output logic tx_valid,
    output logic tx_sop,
    output logic tx_eop,
    output logic [DATA_W-1:0] tx_data,
    output logic [DW_CNT_W-1:0] tx_dw_count,
    output logic tx_nullify,
    output logic tx_prefix_valid,
    output logic [PFX_W-1:0] tx_prefix,
    input logic [CR_HDR_W-1:0] cr_p_hdr,
    input logic [CR_DATA_W-1:0] cr_p_data,
    input logic [CR_HDR_W-1:0] cr_np_hdr,
    input logic [CR_DATA_W-1:0] cr_np_data,
    input logic [CR_HDR_W-1:0] cr_cpl_hdr,
    input logic [CR_DATA_W-1:0] cr_cpl_data,
    input logic cr_p_hdr_inf,
    input logic cr_p_data_inf,
    input logic cr_np_hdr_inf,
    input logic cr_np_data_inf,
    input logic cr_cpl_hdr_inf,
    input logic cr_cpl_data_inf
);

  localparam int unsigned TYPES = 3;
  localparam int unsigned HDR_CNT_W = CR_HDR_W + 1;
  localparam int unsigned DATA_CNT_W = CR_DATA_W + 1;

  logic [TYPES-1:0][CR_HDR_W-1:0] hdr_grant;
  logic [TYPES-1:0][CR_DATA_W-1:0] data_grant;
  logic [TYPES-1:0] hdr_inf_in;
  logic [TYPES-1:0] data_inf_in;

  assign hdr_grant   = {cr_cpl_hdr, cr_np_hdr, cr_p_hdr};
  assign data_grant  = {cr_cpl_data, cr_np_data, cr_p_data};
  assign hdr_inf_in  = {cr_cpl_hdr_inf, cr_np_hdr_inf, cr_p_hdr_inf};
  assign data_inf_in = {cr_cpl_data_inf, cr_np_data_inf, cr_p_data_inf};

  logic [TYPES-1:0][HDR_CNT_W-1:0] hdr_count;
  logic [TYPES-1:0][DATA_CNT_W-1:0] data_count;
  logic [TYPES-1:0] hdr_inf;
  logic [TYPES-1:0] hdr_one;
  logic [TYPES-1:0] hdr_two;

  // charge of the TLP in progress, kept for a nullify at its last beat
  logic [1:0] open_type;
  logic open_hdr;
  logic [CR_DATA_W-1:0] open_data;

  logic [TYPES-1:0] charge;
  logic [TYPES-1:0] restore;
  logic [1:0] restore_type;
  logic restore_hdr;
  logic [CR_DATA_W-1:0] restore_data;

  // the arbiter registers the charge split by type as well as by cr_type
  assign charge = tx.charge;

  // charge of the TLP starting now, without its infinite parts
  logic charge_hdr;
  logic [CR_DATA_W-1:0] charge_data;

  always_comb begin
    charge_hdr  = 1'b0;
    charge_data = '0;
    for (int t = 0; t < TYPES; t++) begin
      if (tx.cr_type == 2'(t)) begin
        charge_hdr  = !hdr_inf[t];
        charge_data = tx.data_inf[t] ? '0 : tx.cr_data;
      end
    end
  end

  // a one-beat nullified TLP is restored in the cycle it is charged
  assign restore_type = tx.sop ? tx.cr_type : open_type;
  assign restore_hdr  = tx.sop ? charge_hdr : open_hdr;
  assign restore_data = tx.sop ? charge_data : open_data;

  always_comb begin
    for (int t = 0; t < TYPES; t++) begin
      // nullify comes only with a last beat, which the checker asserts on the pins
      restore[t] = tx.valid && tx.nullify && restore_type == 2'(t);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      open_type <= '0;
      open_hdr  <= 1'b0;
      open_data <= '0;
    end else if (tx.valid && tx.sop) begin
      open_type <= tx.cr_type;
      open_hdr  <= charge_hdr;
      open_data <= charge_data;
    end
  end

  // Data credits granted or restored in a cycle are added to the count in the next one. The
  // count feeds the arbiter's credit register through two subtractions, and with the grant
  // pins and the restore decode in front of them that path would not fit in one cycle.
  logic [TYPES-1:0][DATA_CNT_W-1:0] data_in;

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      data_in <= '0;
    end else begin
      for (int t = 0; t < TYPES; t++) begin
        data_in[t] <= DATA_CNT_W'(data_grant[t]) + (restore[t] ? DATA_CNT_W'(restore_data) : '0);
      end
    end
  end

  // next credit counts, zero in reset and while the link is down
  logic [TYPES-1:0][HDR_CNT_W-1:0] hdr_next;
  logic [TYPES-1:0][DATA_CNT_W-1:0] data_sum;
  logic [TYPES-1:0][DATA_CNT_W-1:0] data_next;
  logic credit_clear;

  assign credit_clear = !rst_n || !link_up;

  always_comb begin
    for (int t = 0; t < TYPES; t++) begin
      hdr_next[t] = hdr_count[t] + HDR_CNT_W'(hdr_grant[t]);
      if (charge[t] && !hdr_inf[t]) hdr_next[t] = hdr_next[t] - 1'b1;
      if (restore[t]) hdr_next[t] = hdr_next[t] + HDR_CNT_W'(restore_hdr);
      data_sum[t] = data_count[t] + data_in[t] -
          (tx.data_inf[t] ? '0 : DATA_CNT_W'(tx.charge_data[t]));
      // an infinite type keeps no count, so grants sent with it cannot pile up
      if (hdr_inf[t]) hdr_next[t] = '0;
      if (tx.data_inf[t]) data_sum[t] = '0;
      data_next[t] = data_sum[t];
      if (credit_clear) begin
        hdr_next[t]  = '0;
        data_next[t] = '0;
      end
    end
  end

  // credit counters
  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      hdr_inf <= '0;
      tx.data_inf <= '0;
    end else begin
      hdr_inf <= hdr_inf_in;
      tx.data_inf <= data_inf_in;
    end
    for (int t = 0; t < TYPES; t++) begin
      hdr_count[t] <= hdr_next[t];
      data_count[t] <= data_next[t];
      hdr_one[t] <= hdr_next[t] >= HDR_CNT_W'(1);
      hdr_two[t] <= hdr_next[t] >= HDR_CNT_W'(2);
    end
  end

  // Header credits left after the charge of the TLP starting on tx in this cycle. The counters
  // clear only at the end of the first cycle with the link down, so hdr_ok takes link_up
  // directly to keep a TLP from being granted in that cycle and lost before the pins. The data
  // credits of the next cycle go to the arbiter, which subtracts its grant of this cycle and
  // applies the clear itself.
  always_comb begin
    for (int t = 0; t < TYPES; t++) begin
      tx.hdr_ok[t] = link_up && (hdr_inf[t] || (charge[t] ? hdr_two[t] : hdr_one[t]));
    end
  end

  assign tx.data_next  = data_sum;
  assign tx.data_clear = credit_clear;

  // output register; a TLP cut off by link down is not resumed
  logic passing;

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      passing <= 1'b0;
    end else if (tx.valid && tx.sop) begin
      passing <= !tx.eop;
    end else if (tx.valid && tx.eop) begin
      passing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_valid <= 1'b0;
      tx_sop <= 1'b0;
      tx_eop <= 1'b0;
      tx_nullify <= 1'b0;
      tx_dw_count <= '0;
      tx_prefix_valid <= 1'b0;
    end else begin
      tx_valid <= link_up && tx.valid && (tx.sop || passing);
      tx_sop <= tx.sop;
      tx_eop <= tx.eop;
      tx_nullify <= tx.nullify;
      tx_dw_count <= tx.dw_count;
      tx_prefix_valid <= link_up && tx.valid && tx.sop && tx.pfx[0].present;
    end
  end

  always_ff @(posedge clk) begin
    tx_data   <= tx.data;
    tx_prefix <= pfx_dword(tx.pfx[0]);
  end

endmodule
