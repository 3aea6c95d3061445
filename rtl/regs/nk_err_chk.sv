// Assertions for nk_err
module nk_err_chk
  import nk_pkg::*;
#(
    parameter int unsigned COUNT_W = 4,
    parameter int unsigned LANES = 1,
    parameter int unsigned CHANNELS = NUM_SIDES * LANES,
    parameter logic [CSR_QW_ADDR_W-1:0] QW_STATUS_MASK = '0
) (
    input logic clk,
    input logic rst_n,
    input logic [CHANNELS-1:0] req,
    input logic [CHANNELS-1:0] write,
    input logic [CHANNELS-1:0][CSR_QW_ADDR_W-1:0] addr,
    input logic [CHANNELS-1:0][7:0] strb,
    input logic [CHANNELS-1:0][63:0] wdata,
    input logic [CHANNELS-1:0][63:0] rdata,
    input logic [NUM_SIDES-1:0] contained,
    input logic [NUM_SIDES-1:0] link_down,
    input logic [NUM_SIDES-1:0] contain_write,
    input logic [NUM_SIDES-1:0] contain_value,
    input logic [NUM_SIDES-1:0] exit_pending,
    input logic [NUM_SIDES-1:0] flush_busy,
    input logic [NUM_SIDES-1:0][2:0] side_sev_q,
    input logic [NUM_SIDES-1:0] side_any_q,
    input logic mismatch_unmasked,
    input logic [NUM_SIDES-1:0] fatal_contain_en,
    input logic [NUM_ERR_TYPES-1:0] err_status,
    input logic [NUM_ERR_TYPES-1:0] status_clear,
    input logic [NUM_ERR_TYPES-1:0][COUNT_W-1:0] type_count_q,
    input logic first_valid,
    input logic first_clear,
    input logic pick_valid_q,
    input logic [HDR_W-1:0] first_hdr,
    input logic first_pfx_valid,
    input logic [PFX_W-1:0] first_pfx,
    input logic pick_pfx_valid_q,
    input logic [PFX_W-1:0] pick_pfx_q
);

  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_side
    // containment has a cause
    a_contain_entry :
    assert property (@(posedge clk) disable iff (!rst_n) !contained[s] ##1 contained[s] |-> $past(
        link_down[s] || (side_sev_q[s][2] && fatal_contain_en[s]) ||
              (contain_write[s] && contain_value[s])
    ));

    a_contain_exit :
    assert property (@(posedge clk) disable iff (!rst_n) contained[s] ##1 !contained[s] |-> $past(
        exit_pending[s] || (contain_write[s] && !contain_value[s])
    ));

    a_no_exit_while_flushing :
    assert property (@(posedge clk) disable iff (!rst_n) contained[s] ##1 !contained[s] |-> !$past(
        flush_busy[s]
    ));

    a_link_down_contains :
    assert property (@(posedge clk) disable iff (!rst_n) link_down[s] |=> contained[s]);
  end

  // a status bit rises only with an event of its type, and a clear loses no event
  for (genvar t = 0; t < NUM_ERR_TYPES; t++) begin : g_type
    a_status_rise :
    assert property (@(posedge clk) disable iff (!rst_n) !err_status[t] ##1 err_status[t] |-> $past(
        type_count_q[t] != '0
    ));

    a_status_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        err_status[t] && !status_clear[t] |=> err_status[t]);

    a_event_lands :
    assert property (@(posedge clk) disable iff (!rst_n) type_count_q[t] != '0 |=> err_status[t]);
  end

  // the configuration mismatch reaches both sides, and interrupts both unless its status
  // bit is already set when it is applied
  a_mismatch_both_sides :
  assert property (@(posedge clk) disable iff (!rst_n)
      mismatch_unmasked |=> (side_any_q == '1 || err_status[ERR_CFG_MISMATCH]) &&
      side_sev_q[SIDE_H][0] && side_sev_q[SIDE_C][0]);

  // an error interrupt needs a report applied in its cycle to a clear status bit
  logic [NUM_ERR_TYPES-1:0] type_applied;

  always_comb begin
    for (int t = 0; t < NUM_ERR_TYPES; t++) type_applied[t] = type_count_q[t] != '0;
  end

  a_error_irq_on_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_any_q != '0 |-> (type_applied & ~err_status) != '0);

  // the first-error log holds until software clears it
  a_first_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_valid && !first_clear |=> first_valid && $stable(
      first_hdr
  ) && $stable(
      first_pfx_valid
  ) && $stable(
      first_pfx
  ));

  // the logged prefix is the picked report's, and zero without one
  a_first_pfx_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid_q && (!first_valid || first_clear) |=>
      first_pfx_valid == $past(
      pick_pfx_valid_q
  ) && first_pfx == $past(
      pick_pfx_q
  ))
  else $error("first-error log took another prefix than its report's");

  a_first_pfx_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !first_pfx_valid |-> first_pfx == '0)
  else $error("first-error prefix set without a prefix");

  a_first_pfx_logged :
  assert property (@(posedge clk) disable iff (!rst_n) first_pfx_valid |-> first_valid)
  else $error("first-error prefix valid without a logged error");

  // In the x16 build an ERR_MASK read returns every mask byte that a lower channel of its
  // cycle wrote, the highest such channel's where several wrote it.
  if (LANES > 1) begin : g_order
    localparam logic [31:0] TYPE_BITS = 32'((64'd1 << NUM_ERR_TYPES) - 1);

    for (genvar k = 1; k < CHANNELS; k++) begin : g_read
      logic [31:0] seen_mask;
      logic [31:0] seen_data;

      always_comb begin
        seen_mask = '0;
        seen_data = '0;
        for (int j = 0; j < k; j++) begin
          if (req[j] && write[j] && addr[j] == QW_STATUS_MASK) begin
            for (int b = 0; b < 4; b++) begin
              if (strb[j][4+b]) begin
                seen_mask[8*b+:8] = '1;
                seen_data[8*b+:8] = wdata[j][32+8*b+:8];
              end
            end
          end
        end
      end

      // kept in flops for Verilator, as in the doorbell checker
      logic check_q;
      logic [31:0] seen_mask_q;
      logic [31:0] seen_data_q;

      always_ff @(posedge clk) begin
        check_q <= rst_n && req[k] && !write[k] && addr[k] == QW_STATUS_MASK;
        seen_mask_q <= seen_mask & TYPE_BITS;
        seen_data_q <= seen_data & seen_mask & TYPE_BITS;
      end

      a_mask_read_after_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          check_q |-> (rdata[k][63:32] & seen_mask_q) == seen_data_q)
      else $error("channel %0d read missed a lower channel's ERR_MASK write", k);
    end
  end

  a_first_taken :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid_q |=> first_valid);

endmodule

bind nk_err nk_err_chk #(
    .COUNT_W(EVENT_CNT_W),
    .LANES(LANES),
    .QW_STATUS_MASK(QW_STATUS_MASK)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(csr.req),
    .write(csr.write),
    .addr(csr.addr),
    .strb(csr.strb),
    .wdata(csr.wdata),
    .rdata(csr.rdata),
    .contained(contained),
    .link_down(link_down),
    .contain_write(contain_write),
    .contain_value(contain_value),
    .exit_pending(exit_pending),
    .flush_busy(flush_busy),
    .side_sev_q(side_sev_q),
    .side_any_q(side_any_q),
    .mismatch_unmasked(unmasked[REGS_IN] && inputs[REGS_IN].etype == ERR_CFG_MISMATCH),
    .fatal_contain_en(fatal_contain_en),
    .err_status(err_status),
    .status_clear(status_clear[NUM_ERR_TYPES-1:0]),
    .type_count_q(type_count_q),
    .first_valid(first_valid),
    .first_clear(first_clear),
    .pick_valid_q(pick_valid_q),
    .first_hdr(first_hdr),
    .first_pfx_valid(first_pfx_valid),
    .first_pfx(first_pfx),
    .pick_pfx_valid_q(pick_pfx_valid_q),
    .pick_pfx_q(pick_pfx_q)
);
