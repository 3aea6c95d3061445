// Assertions for nk_doorbell
module nk_doorbell_chk
  import nk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_DOORBELL-1:0] ring,
    input logic [NUM_DOORBELL-1:0] db_status,
    input logic [NUM_DOORBELL-1:0] db_mask,
    input logic [NUM_DOORBELL-1:0] db_irq
);

  // a ring always lands, even against a clear
  a_ring_sets :
  assert property (@(posedge clk) disable iff (!rst_n) ring != '0 |=> (db_status & $past(
      ring
  )) == $past(
      ring
  ));

  // a pulse only for a bit that is set and unmasked
  a_irq_active :
  assert property (@(posedge clk) disable iff (!rst_n) (db_irq & ~(db_status & ~db_mask)) == '0);

endmodule

bind nk_doorbell nk_doorbell_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ring(ring),
    .db_status(db_status),
    .db_mask(db_mask),
    .db_irq(db_irq)
);
