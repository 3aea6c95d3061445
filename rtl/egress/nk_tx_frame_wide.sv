// TX framing of one port in the x16 build. It keeps the controller's credits as the x8 TX
// framing does, but a beat can charge two TLPs of one type and restore two nullified ones, so
// it tells the arbiter whether one or two header credits are free after every charge so far.
// Each half has its own valid, sop, eop, dword count, nullify and prefix on the pins.
module nk_tx_frame_wide
  import nk_pkg::*;
#(
    parameter int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    nk_tx_if.frame tx,
    output logic [LANES-1:0] tx_valid,
    output logic [LANES-1:0] tx_sop,
    output logic [LANES-1:0] tx_eop,
    output logic [LANES*DATA_W-1:0] tx_data,
    output logic [LANES*DW_CNT_W-1:0] tx_dw_count,
    output logic [LANES-1:0] tx_nullify,
    output logic [LANES-1:0] tx_prefix_valid,
    output logic [LANES*PFX_W-1:0] tx_prefix,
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
  // header count at least 1 to 4, for one or two grants behind up to two charges
  logic [TYPES-1:0][5:1] hdr_at_least;

  // charge of the TLP in progress across beats, kept for a nullify at its last half
  logic [1:0] open_type;
  logic open_hdr;
  logic [CR_DATA_W-1:0] open_data;

  // each half's charge without its infinite parts, and the half's restore on nullify
  logic [LANES-1:0] half_hdr;
  logic [LANES-1:0][CR_DATA_W-1:0] half_data;
  logic [LANES-1:0][1:0] restore_type;
  logic [LANES-1:0] restore_hdr;
  logic [LANES-1:0][CR_DATA_W-1:0] restore_data;
  logic [LANES-1:0] restore_half;

  always_comb begin
    for (int h = 0; h < LANES; h++) begin
      half_hdr[h]  = 1'b0;
      half_data[h] = '0;
      for (int t = 0; t < TYPES; t++) begin
        if (tx.cr_type[h] == 2'(t)) begin
          half_hdr[h]  = !hdr_inf[t];
          half_data[h] = tx.data_inf[t] ? '0 : tx.cr_data[h];
        end
      end
    end

    // a nullified TLP that started in this beat is restored from its own half; the low half
    // can also end the TLP carried over from an earlier beat
    restore_type[0] = tx.sop[0] ? tx.cr_type[0] : open_type;
    restore_hdr[0]  = tx.sop[0] ? half_hdr[0] : open_hdr;
    restore_data[0] = tx.sop[0] ? half_data[0] : open_data;
    restore_type[1] = tx.sop[1] ? tx.cr_type[1] : restore_type[0];
    restore_hdr[1]  = tx.sop[1] ? half_hdr[1] : restore_hdr[0];
    restore_data[1] = tx.sop[1] ? half_data[1] : restore_data[0];
    for (int h = 0; h < LANES; h++) restore_half[h] = tx.valid[h] && tx.nullify[h];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      open_type <= '0;
      open_hdr  <= 1'b0;
      open_data <= '0;
    end else if (tx.valid[1] && tx.sop[1]) begin
      open_type <= tx.cr_type[1];
      open_hdr  <= half_hdr[1];
      open_data <= half_data[1];
    end else if (tx.valid[0] && tx.sop[0]) begin
      open_type <= tx.cr_type[0];
      open_hdr  <= half_hdr[0];
      open_data <= half_data[0];
    end
  end

  // restores by type: header count and data sum of up to two nullified TLPs
  logic [TYPES-1:0][1:0] restore_count;
  logic [TYPES-1:0][DATA_CNT_W-1:0] restore_sum;

  always_comb begin
    restore_count = '0;
    restore_sum   = '0;
    for (int h = 0; h < LANES; h++) begin
      for (int t = 0; t < TYPES; t++) begin
        if (restore_half[h] && restore_type[h] == 2'(t)) begin
          restore_count[t] += 2'(restore_hdr[h]);
          restore_sum[t] += DATA_CNT_W'(restore_data[h]);
        end
      end
    end
  end

  // Data credits granted or restored in a cycle are added to the count in the next one, as in
  // the x8 TX framing.
  logic [TYPES-1:0][DATA_CNT_W-1:0] data_in;

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      data_in <= '0;
    end else begin
      for (int t = 0; t < TYPES; t++) begin
        data_in[t] <= DATA_CNT_W'(data_grant[t]) + restore_sum[t];
      end
    end
  end

  // next credit counts, zero in reset and while the link is down
  logic [TYPES-1:0][HDR_CNT_W-1:0] hdr_next;
  logic [TYPES-1:0][DATA_CNT_W-1:0] data_sum;
  logic credit_clear;

  assign credit_clear = !rst_n || !link_up;

  always_comb begin
    for (int t = 0; t < TYPES; t++) begin
      hdr_next[t] = hdr_count[t] + HDR_CNT_W'(hdr_grant[t]) + HDR_CNT_W'(restore_count[t]);
      if (!hdr_inf[t]) hdr_next[t] = hdr_next[t] - HDR_CNT_W'(tx.charge[t]);
      data_sum[t] = data_count[t] + data_in[t] -
          (tx.data_inf[t] ? '0 : DATA_CNT_W'(tx.charge_data[t]));
      if (hdr_inf[t]) hdr_next[t] = '0;
      if (tx.data_inf[t]) data_sum[t] = '0;
      if (credit_clear) begin
        hdr_next[t] = '0;
        data_sum[t] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      hdr_inf <= '0;
      tx.data_inf <= '0;
    end else begin
      hdr_inf <= hdr_inf_in;
      tx.data_inf <= data_inf_in;
    end
    for (int t = 0; t < TYPES; t++) begin
      hdr_count[t]  <= hdr_next[t];
      data_count[t] <= data_sum[t];
      for (int k = 1; k <= 5; k++) hdr_at_least[t][k] <= hdr_next[t] >= HDR_CNT_W'(k);
    end
  end

  // header credits left for one or two grants after the charges on tx in this cycle
  always_comb begin
    for (int t = 0; t < TYPES; t++) begin
      logic [1:0] charged;
      charged = hdr_inf[t] ? 2'd0 : 2'(tx.charge[t]);
      for (int k = 0; k < LANES; k++) begin
        tx.hdr_ok[t][k] = link_up && (hdr_inf[t] || hdr_at_least[t][k+1+int'(charged)]);
      end
    end
  end

  assign tx.data_next  = data_sum;
  assign tx.data_clear = credit_clear;

  // output register; a TLP cut off by link down is not resumed
  logic passing;
  logic [LANES-1:0] send;
  logic [LANES-1:0] open_after;

  for (genvar h = 0; h < LANES; h++) begin : g_send
    logic open_before;
    if (h == 0) begin : g_first
      assign open_before = passing;
    end else begin : g_later
      assign open_before = open_after[h-1];
    end
    assign send[h] = link_up && tx.valid[h] && (tx.sop[h] || open_before);
    assign open_after[h] = tx.valid[h] ? send[h] && !tx.eop[h] : open_before;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      passing <= 1'b0;
    end else begin
      passing <= open_after[LANES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_valid <= '0;
      tx_sop <= '0;
      tx_eop <= '0;
      tx_nullify <= '0;
      tx_dw_count <= '0;
      tx_prefix_valid <= '0;
    end else begin
      tx_valid <= send;
      tx_sop <= tx.sop;
      tx_eop <= tx.eop;
      tx_nullify <= tx.nullify;
      tx_dw_count <= tx.dw_count;
      for (int h = 0; h < LANES; h++) begin
        tx_prefix_valid[h] <= link_up && tx.valid[h] && tx.sop[h] && tx.pfx[h].present;
      end
    end
  end

  always_ff @(posedge clk) begin
    tx_data <= tx.data;
    for (int h = 0; h < LANES; h++) tx_prefix[h*PFX_W+:PFX_W] <= pfx_dword(tx.pfx[h]);
  end

endmodule
