// Tracker register block assertions
module nk_trk_regs_chk
  import nk_pkg::*;
#(
    parameter int unsigned GUESTS = MAX_GUESTS,
    parameter int unsigned LANES  = 1
) (
    input logic clk,
    input logic rst_n,
    nk_csr_if.slave csr,
    input logic [MAX_GUESTS-1:0] ovf_set,
    input logic [MAX_GUESTS-1:0] ovf_sticky,
    input logic ovf_irq,
    input logic [MAX_GUESTS-1:0] ovf_cleared,
    input logic park_start,
    input logic pool_full_sticky,
    input logic pool_full_rise,
    input logic cmp_pending,
    input logic [TIME_W-1:0] cmp_written,
    input logic [TIME_W-1:0] cmp,
    input logic [MAX_GUESTS-1:0][20:0] ring_size,
    input logic [MAX_GUESTS-1:0][19:0] ring_mask,
    input logic [MAX_GUESTS-1:0] guest_enable,
    input logic [MAX_GUESTS-1:0] timer_guests,
    input logic [MAX_GUESTS-1:0] enable_clear,
    input logic [MAX_GUESTS-1:0] draining,
    input logic [MAX_GUESTS-1:0] cut_write,
    input logic [MAX_GUESTS-1:0] cut_again
);

  localparam logic [MAX_GUESTS-1:0] GUESTS_USED = MAX_GUESTS'((1 << GUESTS) - 1);

  for (genvar chan = 0; chan < NUM_SIDES * LANES; chan++) begin : g_chan
    a_read_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !(csr.req[chan] && !csr.write[chan]) |=> csr.rdata[chan] == '0);
  end

  a_overflow_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (ovf_set & ~ovf_sticky) != '0 |=> ovf_irq);

  // a guest whose overflow software clears in the cycle of a new declaration raises it again
  a_overflow_irq_only_on_rise :
  assert property (@(posedge clk) disable iff (!rst_n) ovf_irq |-> $past(
      rst_n && (ovf_set & (~ovf_sticky | ovf_cleared)) != '0
  ));

  a_pool_full_sets :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && park_start |=> pool_full_sticky);

  a_pool_full_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && park_start && !pool_full_sticky |-> pool_full_rise);

  a_pool_full_rise_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) pool_full_rise |-> park_start);

  a_sticky_holds :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> ($past(
      ovf_set
  ) & ~ovf_sticky) == '0);

  // a compare write reaches the timer one cycle late and wins over its advance
  a_compare_reaches_timer :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && cmp_pending |=> cmp == $past(
      cmp_written
  ));

  // guests that do not exist never enable, cut or take timer cuts
  a_guests_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((guest_enable | timer_guests | cut_write | ovf_sticky) & ~GUESTS_USED) == '0);

  for (genvar g = 0; g < GUESTS; g++) begin : g_guest
    a_ring_mask_follows :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> ring_mask[g] == 20'($past(
        ring_size[g]
    ) - 1'b1));

    // an own-enable clear is a cut, and is refused with the bit kept while the guest drains
    a_enable_clear_cuts :
    assert property (@(posedge clk) disable iff (!rst_n) enable_clear[g] |-> cut_write[g]);

    a_enable_clear_refused :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && enable_clear[g] && draining[g] |=> guest_enable[g]);

    // with two lanes a later lane of the side may set the bit again
    if (LANES == 1) begin : g_one_lane
      a_enable_clear_taken :
      assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && enable_clear[g] && !draining[g] |=> !guest_enable[g]);
    end

    a_cut_again_with_cut :
    assert property (@(posedge clk) disable iff (!rst_n) cut_again[g] |-> cut_write[g]);
  end

  if (LANES == 1) begin : g_no_second_cut
    a_no_cut_again :
    assert property (@(posedge clk) disable iff (!rst_n) cut_again == '0);
  end

endmodule

bind nk_trk_regs nk_trk_regs_chk #(
    .GUESTS(GUESTS),
    .LANES (LANES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr(csr),
    .ovf_set(ovf_set),
    .ovf_sticky(ovf_sticky),
    .ovf_irq(ovf_irq),
    .ovf_cleared(ovf_cleared),
    .park_start(park_start),
    .pool_full_sticky(pool_full_sticky),
    .pool_full_rise(pool_full_rise),
    .cmp_pending(cmp_pending),
    .cmp_written(cmp_written),
    .cmp(cmp),
    .ring_size(ring_size),
    .ring_mask(ring_mask),
    .guest_enable(guest_enable),
    .timer_guests(timer_guests),
    .enable_clear(enable_clear),
    .draining(draining),
    .cut_write(cut_write),
    .cut_again(cut_again)
);
