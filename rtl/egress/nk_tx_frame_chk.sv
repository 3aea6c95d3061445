// TX framing checks: credits never go negative or wrap, the arbiter's registered data
// credits match the counts, TX beat structure on the pins, idle in reset and while the link
// is down
module nk_tx_frame_chk
  import nk_pkg::*;
#(
    localparam int unsigned TYPES = 3,
    localparam int unsigned HDR_CNT_W = CR_HDR_W + 1,
    localparam int unsigned DATA_CNT_W = CR_DATA_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic [TYPES-1:0] charge,
    input logic [TYPES-1:0] restore,
    input logic [TYPES-1:0] hdr_inf,
    input logic [TYPES-1:0] data_inf,
    input logic [TYPES-1:0][HDR_CNT_W-1:0] hdr_count,
    input logic [TYPES-1:0][DATA_CNT_W-1:0] data_count,
    input logic [TYPES-1:0][CR_HDR_W-1:0] hdr_grant,
    input logic [TYPES-1:0][CR_DATA_W-1:0] data_grant,
    input logic [1:0] cr_type,
    input logic [CR_DATA_W-1:0] cr_data,
    input logic [TYPES-1:0][CR_DATA_W-1:0] charge_data,
    input logic [CR_DATA_W-1:0] restore_data,
    input logic [TYPES-1:0] hdr_ok,
    input logic [TYPES-1:0][DATA_CNT_W-1:0] data_avail,
    input logic [TYPES-1:0][DATA_CNT_W-1:0] data_in,
    input logic start,
    input logic tx_valid,
    input logic tx_sop,
    input logic tx_eop,
    input logic tx_nullify,
    input logic tx_prefix_valid,
    input logic [PFX_W-1:0] tx_prefix,
    input pfx_t pfx
);

  for (genvar t = 0; t < TYPES; t++) begin : g_type
    // the arbiter's charge by type must agree with the beat's own type and amount
    a_charge_by_type :
    assert property (@(posedge clk) disable iff (!rst_n)
        charge[t] == (start && cr_type == 2'(t)) &&
        charge_data[t] == (charge[t] ? cr_data : '0))
    else $error("charge by type differs from the beat's credit type (type %0d)", t);

    a_hdr_covered :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        charge[t] && !hdr_inf[t] |-> hdr_count[t] >= HDR_CNT_W'(1))
    else $error("header credit charged without one free (type %0d)", t);

    a_data_covered :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        charge[t] && !data_inf[t] |-> data_count[t] >= DATA_CNT_W'(cr_data))
    else $error("data credits charged beyond those free (type %0d)", t);

    // the arbiter's registered data credits are what is left after every charge so far
    a_data_avail_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        data_avail[t] == data_count[t] - DATA_CNT_W'(charge_data[t]))
    else $error("arbiter's data credits differ from the count less the charge (type %0d)", t);

    a_hdr_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        {1'b0, hdr_count[t]} + (HDR_CNT_W + 1)'(hdr_grant[t]) + (HDR_CNT_W + 1)'(restore[t])
        < (HDR_CNT_W + 1)'(1 << HDR_CNT_W))
    else $error("header credit count wraps (type %0d)", t);

    // granted and restored data credits join the count one cycle later
    a_data_in :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        rst_n && link_up |=> data_in[t] == DATA_CNT_W'($past(
        data_grant[t]
    )) + ($past(
        restore[t]
    ) ? DATA_CNT_W'($past(
        restore_data
    )) : '0))
    else $error("granted or restored data credits lost (type %0d)", t);

    a_data_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        {1'b0, data_count[t]} + (DATA_CNT_W + 1)'(data_in[t]) < (DATA_CNT_W + 1)'(1 << DATA_CNT_W))
    else $error("data credit count wraps (type %0d)", t);
  end

  // no grant in a cycle with the link down, so no TLP starts toward the pins after one
  a_no_credit_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) !link_up |-> hdr_ok == '0)
  else $error("credit offered while the link is down");

  a_no_start_after_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(link_up) |-> !start)
  else $error("TLP granted while the link was down");

  // pins: idle in reset and link down, whole TLPs without gaps
  logic pin_open;

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) pin_open <= 1'b0;
    else if (tx_valid) pin_open <= !tx_eop;
  end

  a_idle_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(link_up) |-> !tx_valid)
  else $error("TX beat while the link was down");

  // Checked from the second reset cycle on, because the first edge is what clears a random
  // start state.
  a_idle_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !tx_valid)
  else $error("TX beat out of reset");

  a_pin_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !link_up) pin_open |-> tx_valid && !tx_sop)
  else $error("gap or new sop inside a TLP on the TX pins");

  a_pin_sop_first :
  assert property (@(posedge clk) disable iff (!rst_n || !link_up) tx_valid && !pin_open |-> tx_sop)
  else $error("TX pin beat outside a TLP");

  a_nullify_at_eop :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && tx_nullify |-> tx_eop)
  else $error("nullify off the last beat");

  // the prefix goes with the first beat of a forwarded TLP that has one, and with no other
  a_prefix_at_sop :
  assert property (@(posedge clk) disable iff (!rst_n) tx_prefix_valid |-> tx_valid && tx_sop)
  else $error("TX prefix off a first beat");

  a_prefix_of_tlp :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_sop |-> tx_prefix_valid == $past(
      pfx.present
  ))
  else $error("TX prefix valid differs from the TLP's prefix");

  a_prefix_idle_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !tx_prefix_valid)
  else $error("TX prefix valid out of reset");

  a_prefix_idle_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(link_up) |-> !tx_prefix_valid)
  else $error("TX prefix valid while the link was down");

  a_prefix_dword :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_prefix_valid |-> tx_prefix[31:24] == PFX_PASID && tx_prefix[21:20] == 2'b00)
  else $error("TX prefix is not a PASID prefix");

endmodule

bind nk_tx_frame nk_tx_frame_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .link_up(link_up),
    .charge(charge),
    .restore(restore),
    .hdr_inf(hdr_inf),
    .data_inf(tx.data_inf),
    .hdr_count(hdr_count),
    .data_count(data_count),
    .hdr_grant(hdr_grant),
    .data_grant(data_grant),
    .cr_type(tx.cr_type),
    .cr_data(tx.cr_data),
    .charge_data(tx.charge_data),
    .restore_data(restore_data),
    .hdr_ok(tx.hdr_ok),
    .data_avail(tx.data_avail),
    .data_in(data_in),
    .start(tx.valid && tx.sop),
    .tx_valid(tx_valid),
    .tx_sop(tx_sop),
    .tx_eop(tx_eop),
    .tx_nullify(tx_nullify),
    .tx_prefix_valid(tx_prefix_valid),
    .tx_prefix(tx_prefix),
    .pfx(tx.pfx[0])
);
