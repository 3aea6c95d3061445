// TX framing of one port. We keep the P, NP and CPL credits that the controller grants, charge
// each TLP at its first half and tell the egress arbiter what is left after every charge so
// far, for one grant per beat or, in the x16 build, two. A nullified TLP gets its charge back,
// because the controller returns nothing for it. Link down clears the credits, and TX is idle
// from the first cycle with the link down until the link is up and a TLP starts.
module nk_tx_frame
  import nk_pkg::*;
#(
    parameter int unsigned LANES = 1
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
  localparam int unsigned CHARGE_W = $clog2(LANES + 1);
  // up to LANES grants behind any charge the field can hold, so every index is in range
  localparam int unsigned HDR_LEVELS = LANES + (1 << CHARGE_W) - 1;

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
  // header count at least 1, 2, .. HDR_LEVELS
  logic [TYPES-1:0][HDR_LEVELS:1] hdr_at_least;

  // The credit registers hold their values without the clear of link down and reset, and the
  // clear is registered on its own and zeroes them as they are read in the next cycle. The
  // link_up and rst_n pins then reach only that register, and the grant pins only theirs.
  // Every input pin takes a chain of hold buffers before the registers behind it, because
  // those are clocked long after the port delay, and a cone that two pins share can take both
  // chains in series, which at WC is longer than the cycle allows.
  logic [TYPES-1:0][HDR_CNT_W-1:0] hdr_held;
  logic [TYPES-1:0][DATA_CNT_W-1:0] data_held;
  logic [TYPES-1:0][HDR_LEVELS:1] at_least_held;
  logic [TYPES-1:0] hdr_inf_held;
  logic [TYPES-1:0] data_inf_held;
  logic cleared;

  always_comb begin
    for (int t = 0; t < TYPES; t++) begin
      hdr_count[t]    = cleared ? '0 : hdr_held[t];
      data_count[t]   = cleared ? '0 : data_held[t];
      hdr_at_least[t] = cleared ? '0 : at_least_held[t];
    end
    hdr_inf     = cleared ? '0 : hdr_inf_held;
    tx.data_inf = cleared ? '0 : data_inf_held;
  end

  // charge of the TLP in progress across beats, kept for a nullify at its last half
  logic [1:0] open_type;
  logic open_hdr;
  logic [CR_DATA_W-1:0] open_data;

  // each half's charge without its infinite parts, and what a nullify there gives back
  logic [LANES-1:0] half_hdr;
  logic [LANES-1:0][CR_DATA_W-1:0] half_data;
  logic [LANES-1:0][1:0] restore_type;
  logic [LANES-1:0] restore_hdr;
  logic [LANES-1:0][CR_DATA_W-1:0] restore_data;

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
  end

  // A nullified TLP that started in this beat is restored from its own half, so a one-half
  // TLP is restored in the cycle it is charged. Otherwise the half ends the TLP open before it.
  for (genvar h = 0; h < LANES; h++) begin : g_restore
    if (h == 0) begin : g_first
      assign restore_type[h] = tx.sop[h] ? tx.cr_type[h] : open_type;
      assign restore_hdr[h]  = tx.sop[h] ? half_hdr[h] : open_hdr;
      assign restore_data[h] = tx.sop[h] ? half_data[h] : open_data;
    end else begin : g_later
      assign restore_type[h] = tx.sop[h] ? tx.cr_type[h] : restore_type[h-1];
      assign restore_hdr[h]  = tx.sop[h] ? half_hdr[h] : restore_hdr[h-1];
      assign restore_data[h] = tx.sop[h] ? half_data[h] : restore_data[h-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      open_type <= '0;
      open_hdr  <= 1'b0;
      open_data <= '0;
    end else begin
      for (int h = 0; h < LANES; h++) begin
        if (tx.valid[h] && tx.sop[h]) begin
          open_type <= tx.cr_type[h];
          open_hdr  <= half_hdr[h];
          open_data <= half_data[h];
        end
      end
    end
  end

  // restores by type, header count and data sum; nullify comes only with a last half, which
  // the checker asserts on the pins
  logic [TYPES-1:0][CHARGE_W-1:0] restore_count;
  logic [TYPES-1:0][DATA_CNT_W-1:0] restore_sum;

  always_comb begin
    restore_count = '0;
    restore_sum   = '0;
    for (int h = 0; h < LANES; h++) begin
      for (int t = 0; t < TYPES; t++) begin
        if (tx.valid[h] && tx.nullify[h] && restore_type[h] == 2'(t)) begin
          restore_count[t] += CHARGE_W'(restore_hdr[h]);
          restore_sum[t] += DATA_CNT_W'(restore_data[h]);
        end
      end
    end
  end

  // Data credits granted or restored in a cycle are added to the count in the next one. The
  // count feeds the arbiter's credit register through two subtractions, and with the grant
  // pins and the restore decode in front of them that path would not fit in one cycle.
  logic [TYPES-1:0][DATA_CNT_W-1:0] data_in;
  logic [TYPES-1:0][DATA_CNT_W-1:0] data_in_held;

  always_ff @(posedge clk) begin
    for (int t = 0; t < TYPES; t++) begin
      data_in_held[t] <= DATA_CNT_W'(data_grant[t]) + restore_sum[t];
    end
  end

  assign data_in = cleared ? '0 : data_in_held;

  // next credit counts, zero after reset and while the link is down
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
      // an infinite type keeps no count, so grants sent with it cannot pile up
      if (hdr_inf[t]) hdr_next[t] = '0;
      if (tx.data_inf[t]) data_sum[t] = '0;
    end
  end

  // credit counters
  always_ff @(posedge clk) begin
    hdr_inf_held <= hdr_inf_in;
    data_inf_held <= data_inf_in;
    cleared <= credit_clear;
    for (int t = 0; t < TYPES; t++) begin
      hdr_held[t]  <= hdr_next[t];
      data_held[t] <= data_sum[t];
      for (int k = 1; k <= HDR_LEVELS; k++) at_least_held[t][k] <= hdr_next[t] >= HDR_CNT_W'(k);
    end
  end

  // Header credits left for one (or, in the x16 build, two) grants after the charges on tx in
  // this cycle. The counters clear only at the end of the first cycle with the link down, so
  // hdr_ok can still be set in that cycle. The arbiter takes link_up itself and grants only
  // drops while it is low, so no TLP is granted then and lost before the pins. The data
  // credits of the next cycle go to the arbiter, which subtracts its grant of this cycle and
  // applies the clear itself.
  always_comb begin
    for (int t = 0; t < TYPES; t++) begin
      for (int k = 0; k < LANES; k++) begin
        tx.hdr_ok[t][k] = hdr_inf[t] || hdr_at_least[t][k+1+int'(tx.charge[t])];
      end
    end
  end

  assign tx.data_next  = data_sum;
  assign tx.data_clear = credit_clear;

  // output register; a TLP cut off by link down is not resumed
  logic passing;
  logic [LANES-1:0] send;
  logic open_after;

  always_comb begin
    logic open;
    open = passing;
    for (int h = 0; h < LANES; h++) begin
      send[h] = link_up && tx.valid[h] && (tx.sop[h] || open);
      if (tx.valid[h] && tx.sop[h]) open = !tx.eop[h];
      else if (tx.valid[h] && tx.eop[h]) open = 1'b0;
    end
    open_after = open;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      passing <= 1'b0;
    end else begin
      passing <= open_after;
    end
  end

  logic [LANES-1:0] pin_valid;
  logic [LANES-1:0] pin_prefix_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin_valid <= '0;
      tx_sop <= '0;
      tx_eop <= '0;
      tx_nullify <= '0;
      tx_dw_count <= '0;
      pin_prefix_valid <= '0;
    end else begin
      pin_valid <= send;
      tx_sop <= tx.sop;
      tx_eop <= tx.eop;
      tx_nullify <= tx.nullify;
      tx_dw_count <= tx.dw_count;
      for (int h = 0; h < LANES; h++) begin
        pin_prefix_valid[h] <= link_up && tx.valid[h] && tx.sop[h] && tx.pfx[h].present;
      end
    end
  end

  // We gate the registered valids with the present link_up and rst_n, so that TX is idle in
  // every cycle with the link down or the reset low, the first one included, when the
  // registers still hold a half taken in the cycle before. That half has left the queue and
  // been charged, and it is lost like the rest of a TLP cut off by link down or reset. The
  // gate is on paths from the link_up and rst_n pins to the TX pins and must stay one level
  // deep.
  logic pins_on;

  assign pins_on = link_up && rst_n;
  assign tx_valid = pin_valid & {LANES{pins_on}};
  assign tx_prefix_valid = pin_prefix_valid & {LANES{pins_on}};

  always_ff @(posedge clk) begin
    tx_data <= tx.data;
    for (int h = 0; h < LANES; h++) tx_prefix[h*PFX_W+:PFX_W] <= pfx_dword(tx.pfx[h]);
  end

endmodule
