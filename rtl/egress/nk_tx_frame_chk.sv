// TX framing checks: credits never go negative or wrap, the arbiter's registered data
// credits match the counts, whole TLPs on the pins half by half, idle in reset and while the
// link is down
module nk_tx_frame_chk
  import nk_pkg::*;
#(
    parameter int unsigned LANES = 1,
    localparam int unsigned TYPES = 3,
    localparam int unsigned HDR_CNT_W = CR_HDR_W + 1,
    localparam int unsigned DATA_CNT_W = CR_DATA_W + 1,
    localparam int unsigned CHARGE_W = $clog2(LANES + 1),
    localparam int unsigned CHARGE_DATA_W = CR_DATA_W + LANES - 1
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic [TYPES-1:0][CHARGE_W-1:0] charge,
    input logic [TYPES-1:0][CHARGE_DATA_W-1:0] charge_data,
    input logic [TYPES-1:0][CHARGE_W-1:0] restore_count,
    input logic [TYPES-1:0][DATA_CNT_W-1:0] restore_sum,
    input logic [TYPES-1:0] hdr_inf,
    input logic [TYPES-1:0] data_inf,
    input logic [TYPES-1:0][HDR_CNT_W-1:0] hdr_count,
    input logic [TYPES-1:0][DATA_CNT_W-1:0] data_count,
    input logic [TYPES-1:0][CR_HDR_W-1:0] hdr_grant,
    input logic [TYPES-1:0][CR_DATA_W-1:0] data_grant,
    input logic [TYPES-1:0][DATA_CNT_W-1:0] data_avail,
    input logic [TYPES-1:0][DATA_CNT_W-1:0] data_in,
    input logic [LANES-1:0] half_valid,
    input logic [LANES-1:0] half_sop,
    input logic [LANES-1:0][1:0] half_cr_type,
    input logic [LANES-1:0][CR_DATA_W-1:0] half_cr_data,
    input pfx_t [LANES-1:0] half_pfx,
    input logic [LANES-1:0] tx_valid,
    input logic [LANES-1:0] tx_sop,
    input logic [LANES-1:0] tx_eop,
    input logic [LANES-1:0] tx_nullify,
    input logic [LANES-1:0] tx_prefix_valid,
    input logic [LANES*PFX_W-1:0] tx_prefix
);

  for (genvar t = 0; t < TYPES; t++) begin : g_type
    // the charge by type agrees with the halves' own starts and amounts
    logic [CHARGE_W-1:0] starts;
    logic [CHARGE_DATA_W-1:0] start_data;

    always_comb begin
      starts = '0;
      start_data = '0;
      for (int h = 0; h < LANES; h++) begin
        if (half_valid[h] && half_sop[h] && half_cr_type[h] == 2'(t)) begin
          starts += CHARGE_W'(1);
          start_data += CHARGE_DATA_W'(half_cr_data[h]);
        end
      end
    end

    a_charge_by_type :
    assert property (@(posedge clk) disable iff (!rst_n)
        charge[t] == starts && charge_data[t] == start_data)
    else $error("charge by type differs from the halves' starts (type %0d)", t);

    a_hdr_covered :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        !hdr_inf[t] |-> hdr_count[t] >= HDR_CNT_W'(charge[t]))
    else $error("header credits charged beyond those free (type %0d)", t);

    a_data_covered :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        !data_inf[t] |-> data_count[t] >= DATA_CNT_W'(charge_data[t]))
    else $error("data credits charged beyond those free (type %0d)", t);

    // the arbiter's registered data credits are what is left after every charge so far
    a_data_avail_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        data_avail[t] == data_count[t] - DATA_CNT_W'(charge_data[t]))
    else $error("arbiter's data credits differ from the count less the charge (type %0d)", t);

    a_hdr_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        {1'b0, hdr_count[t]} + (HDR_CNT_W + 1)'(hdr_grant[t]) + (HDR_CNT_W + 1)'(restore_count[t])
        < (HDR_CNT_W + 1)'(1 << HDR_CNT_W))
    else $error("header credit count wraps (type %0d)", t);

    // granted and restored data credits join the count one cycle later
    a_data_in :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        rst_n && link_up |=> data_in[t] == DATA_CNT_W'($past(
        data_grant[t]
    )) + $past(
        restore_sum[t]
    ))
    else $error("granted or restored data credits lost (type %0d)", t);

    a_data_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        {1'b0, data_count[t]} + (DATA_CNT_W + 1)'(data_in[t]) < (DATA_CNT_W + 1)'(1 << DATA_CNT_W))
    else $error("data credit count wraps (type %0d)", t);
  end

  // no grant in a cycle with the link down, so no TLP starts toward the pins after one
  a_no_start_after_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      link_up
  ) |-> (half_valid & half_sop) == '0)
  else $error("TLP granted while the link was down");

  // pins: idle in reset and link down, each TLP's halves back to back
  logic pin_open;
  logic [LANES:0] open_at;

  always_comb begin
    open_at[0] = pin_open;
    for (int h = 0; h < LANES; h++) open_at[h+1] = tx_valid[h] ? !tx_eop[h] : open_at[h];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) pin_open <= 1'b0;
    else pin_open <= open_at[LANES];
  end

  a_idle_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(link_up) |-> tx_valid == '0)
  else $error("TX half while the link was down");

  // also the first cycle with the link down, whose half was registered with the link up
  a_idle_link_low :
  assert property (@(posedge clk) disable iff (!rst_n) !link_up |-> tx_valid == '0)
  else $error("TX half while the link is down");

  // every cycle with the reset low, the first one included, whatever the registers hold
  a_idle_reset :
  assert property (@(posedge clk) !rst_n |-> tx_valid == '0)
  else $error("TX half in reset");

  a_prefix_idle_reset :
  assert property (@(posedge clk) !rst_n |-> tx_prefix_valid == '0)
  else $error("TX prefix valid in reset");

  a_prefix_idle_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(link_up) |-> tx_prefix_valid == '0)
  else $error("TX prefix valid while the link was down");

  a_prefix_idle_link_low :
  assert property (@(posedge clk) disable iff (!rst_n) !link_up |-> tx_prefix_valid == '0)
  else $error("TX prefix valid while the link is down");

  for (genvar h = 0; h < LANES; h++) begin : g_half
    a_pin_no_gap :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        open_at[h] |-> tx_valid[h] && !tx_sop[h])
    else $error("idle half or new sop inside a TLP on the TX pins (half %0d)", h);

    a_pin_sop_first :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        tx_valid[h] && !open_at[h] |-> tx_sop[h])
    else $error("TX pin half outside a TLP (half %0d)", h);

    a_nullify_at_eop :
    assert property (@(posedge clk) disable iff (!rst_n) tx_valid[h] && tx_nullify[h] |-> tx_eop[h])
    else $error("nullify off the last half (half %0d)", h);

    // the prefix goes with the first half of a forwarded TLP that has one, and with no other
    a_prefix_at_sop :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_prefix_valid[h] |-> tx_valid[h] && tx_sop[h])
    else $error("TX prefix off a first half (half %0d)", h);

    a_prefix_of_tlp :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_valid[h] && tx_sop[h] |-> tx_prefix_valid[h] == $past(
        half_pfx[h].present
    ))
    else $error("TX prefix valid differs from the TLP's prefix (half %0d)", h);

    a_prefix_dword :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_prefix_valid[h] |->
        tx_prefix[h*PFX_W+24+:8] == PFX_PASID && tx_prefix[h*PFX_W+20+:2] == 2'b00)
    else $error("TX prefix is not a PASID prefix (half %0d)", h);
  end

endmodule

bind nk_tx_frame nk_tx_frame_chk #(
    .LANES(LANES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .link_up(link_up),
    .charge(tx.charge),
    .charge_data(tx.charge_data),
    .restore_count(restore_count),
    .restore_sum(restore_sum),
    .hdr_inf(hdr_inf),
    .data_inf(tx.data_inf),
    .hdr_count(hdr_count),
    .data_count(data_count),
    .hdr_grant(hdr_grant),
    .data_grant(data_grant),
    .data_avail(tx.data_avail),
    .data_in(data_in),
    .half_valid(tx.valid),
    .half_sop(tx.sop),
    .half_cr_type(tx.cr_type),
    .half_cr_data(tx.cr_data),
    .half_pfx(tx.pfx),
    .tx_valid(tx_valid),
    .tx_sop(tx_sop),
    .tx_eop(tx_eop),
    .tx_nullify(tx_nullify),
    .tx_prefix_valid(tx_prefix_valid),
    .tx_prefix(tx_prefix)
);
