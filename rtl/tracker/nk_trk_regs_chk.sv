// Tracker register block assertions
module nk_trk_regs_chk
  import nk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    nk_csr_if.slave csr,
    input logic ovf_set,
    input logic ovf_sticky,
    input logic ovf_irq,
    input logic cmp_pending,
    input logic [TIME_W-1:0] cmp_written,
    input logic [TIME_W-1:0] cmp,
    input logic [20:0] ring_size,
    input logic [19:0] ring_mask
);

  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_side
    a_read_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !(csr.req[side] && !csr.write[side]) |=> csr.rdata[side] == '0);
  end

  a_overflow_irq :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && ovf_set && !ovf_sticky |=> ovf_irq);

  a_overflow_irq_only_on_rise :
  assert property (@(posedge clk) disable iff (!rst_n) ovf_irq |-> $past(
      rst_n && ovf_set && !ovf_sticky
  ));

  a_sticky_holds :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && ovf_set |=> ovf_sticky);

  // a compare write reaches the timer one cycle late and wins over its advance
  a_compare_reaches_timer :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && cmp_pending |=> cmp == $past(
      cmp_written
  ));

  a_ring_mask_follows :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> ring_mask == 20'($past(
      ring_size
  ) - 1'b1));

endmodule

bind nk_trk_regs nk_trk_regs_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr(csr),
    .ovf_set(ovf_set),
    .ovf_sticky(ovf_sticky),
    .ovf_irq(ovf_irq),
    .cmp_pending(cmp_pending),
    .cmp_written(cmp_written),
    .cmp(cmp),
    .ring_size(ring_size),
    .ring_mask(ring_mask)
);
