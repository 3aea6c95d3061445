// Dirty-page tracker: the core (descriptor queue, bin map, bitmap store) and its control
// (registers, cut timer, per-guest epochs, drain and log writer).
module nk_tracker
  import nk_pkg::*;
#(
    parameter int unsigned GUESTS = MAX_GUESTS,
    parameter int unsigned LANES  = 1
) (
    input logic clk,
    input logic rst_n,

    nk_desc_if.dst desc,
    // every guest's parity and own enable, snapshotted by C RX framing with each TLP
    output logic [MAX_GUESTS-1:0] epoch_parity,
    output logic [MAX_GUESTS-1:0] track_enable,
    output logic desc_left,

    nk_csr_if.slave csr,
    /* verilator lint_off UNUSEDSIGNAL */
    // the log writer needs only the host's ID and max payload size
    input cfg_side_t cfg_h,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic host_contained,

    nk_qwr_if.src lp,
    output logic lp_request,
    output logic [NUM_IRQ_SRC-1:0] irq,
    // the initialization sweep is over; RX credits wait for it
    output logic init_done
);

  localparam int unsigned RING_IDX_W = 20;

  nk_trk_if trk ();

  nk_trk_core #(
      .GUESTS(GUESTS),
      .LANES (LANES)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .desc(desc),
      .desc_left(desc_left),
      .trk(trk)
  );

  assign init_done = trk.init_done;

  // registers
  logic [MAX_GUESTS-1:0] guest_enable;
  logic [MAX_GUESTS-1:0] timer_guests;
  logic [MAX_GUESTS-1:0][ADDR_W-1:4] ring_base;
  logic [MAX_GUESTS-1:0][RING_IDX_W-1:0] ring_mask;
  logic [MAX_GUESTS-1:0][RING_IDX_W-1:0] ring_cons;
  logic [MAX_GUESTS-1:0][RING_IDX_W-1:0] ring_prod;
  logic [MAX_GUESTS-1:0][ADDR_W-1:2] crec_addr;
  logic [MAX_GUESTS-1:0][ADDR_W-1:2] pidx_addr;
  logic [MAX_GUESTS-1:0][ADDR_W-1:4] cut_ring_base;
  logic [MAX_GUESTS-1:0][ADDR_W-1:2] cut_crec_addr;
  logic [MAX_GUESTS-1:0][ADDR_W-1:2] cut_pidx_addr;
  logic [MAX_GUESTS-1:0] cut_write;
  logic [MAX_GUESTS-1:0] cut_again;
  logic timer_load;
  logic [TIME_W-1:0] timer_load_value;
  logic cmp_write;
  logic [TIME_W-1:0] cmp_value;
  logic cmp_enable_next;
  logic [31:0] period_next;
  logic [TIME_W-1:0] timer;
  logic [TIME_W-1:0] cmp;
  logic timer_fire;

  // epochs
  logic [MAX_GUESTS-1:0] parity;
  logic [MAX_GUESTS-1:0][EPOCH_W-1:0] epoch;
  logic [MAX_GUESTS-1:0] draining;
  logic [MAX_GUESTS-1:0] old_parity;
  logic [MAX_GUESTS-1:0][EPOCH_W-1:0] closing_epoch;
  logic [MAX_GUESTS-1:0][TIME_W-1:0] cut_time;
  logic [MAX_GUESTS-1:0] pipe_clear;
  logic [MAX_GUESTS-1:0] drain_done;
  logic [MAX_GUESTS-1:0] overrun;
  logic [MAX_GUESTS-1:0] old_pending;

  // drain and log writer
  logic [MAX_GUESTS-1:0] old_clear;
  logic [MAX_GUESTS-1:0] work_idle;
  logic [MAX_GUESTS-1:0] rec_busy;
  logic [MAX_GUESTS-1:0][1:0] ovf_parity;
  logic [MAX_GUESTS-1:0] ovf_set;
  // the 1.0 drain and core take guest 0's bits only
  logic [MAX_GUESTS-1:0] ovf_sticky;
  logic [2:0] records_written;
  logic [GUEST_W-1:0] records_guest;
  logic [MAX_GUESTS-1:0] epoch_done;
  logic ovf_irq;
  logic overrun_rise;
  logic pool_full_rise;
  logic rec_ready;
  logic rec_push;
  logic [4:0][127:0] rec_slots;
  logic [2:0] rec_count;
  logic rec_full;
  logic [GUEST_W-1:0] rec_guest;

  // core events with their guests
  logic [GUEST_W-1:0] bit_set_guest;
  logic [GUEST_W-1:0] discard_guest;
  logic discard_counted;

  // A write dropped while the master enable is off only leaves the pending count. It is no
  // loss of a tracked page, so it declares no overflow and is not counted as a discard.
  assign discard_counted = trk.discard && !trk.discard_off;

  assign epoch_parity = parity;
  assign track_enable = guest_enable;

  // a second cut of a guest from one side's two lanes, refused a cycle later like nk_epoch's
  logic [MAX_GUESTS-1:0] cut_again_q;
  logic [MAX_GUESTS-1:0] overrun_any;

  always_ff @(posedge clk) begin
    if (!rst_n) cut_again_q <= '0;
    else cut_again_q <= cut_again;
  end

  assign overrun_any = overrun | cut_again_q;

  nk_trk_regs #(
      .GUESTS(GUESTS),
      .RING_IDX_W(RING_IDX_W),
      .LANES(LANES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr),
      .enable(trk.enable),
      .stall_limit(trk.stall_limit),
      .guest_enable(guest_enable),
      .timer_guests(timer_guests),
      .ring_base(ring_base),
      .ring_mask(ring_mask),
      .ring_cons(ring_cons),
      .crec_addr(crec_addr),
      .pidx_addr(pidx_addr),
      .cut_ring_base(cut_ring_base),
      .cut_crec_addr(cut_crec_addr),
      .cut_pidx_addr(cut_pidx_addr),
      .cut_write(cut_write),
      .cut_again(cut_again),
      .timer_load(timer_load),
      .timer_load_value(timer_load_value),
      .cmp_write(cmp_write),
      .cmp_value(cmp_value),
      .cmp_enable_next(cmp_enable_next),
      .period_next(period_next),
      .init_done(trk.init_done),
      .draining(draining),
      .parity(parity),
      .pool_full(trk.parked),
      .ring_prod(ring_prod),
      .epoch(epoch),
      .timer(timer),
      .cmp(cmp),
      .ovf_parity(ovf_parity),
      .ovf_set(ovf_set),
      .overrun_set(overrun_any),
      .records_written(records_written),
      .records_guest(records_guest),
      .epoch_done(epoch_done),
      .park_start(trk.park_start),
      .discard(discard_counted),
      .discard_guest(discard_guest),
      .ovf_sticky(ovf_sticky),
      .ovf_irq(ovf_irq),
      .overrun_rise(overrun_rise),
      .pool_full_rise(pool_full_rise)
  );

  nk_cut_timer u_timer (
      .clk(clk),
      .rst_n(rst_n),
      .load(timer_load),
      .load_value(timer_load_value),
      .cmp_write(cmp_write),
      .cmp_value(cmp_value),
      .cmp_enable_next(cmp_enable_next),
      .period_next(period_next),
      .timer(timer),
      .cmp(cmp),
      .fire(timer_fire)
  );

  nk_epoch #(
      .GUESTS(GUESTS),
      .LANES (LANES)
  ) u_epoch (
      .clk(clk),
      .rst_n(rst_n),
      .cut_write(cut_write),
      .timer_fire(timer_fire),
      .timer_guests(timer_guests),
      .timer(timer),
      .pend_inc(desc.pend_inc),
      .pend_inc_guest(desc.pend_inc_guest),
      .pend_inc_parity(desc.pend_inc_parity),
      .pend_drop(desc.pend_drop),
      .pend_drop_guest(desc.pend_drop_guest),
      .pend_drop_parity(desc.pend_drop_parity),
      .bit_set(trk.bit_set),
      .bit_set_guest(bit_set_guest),
      .bit_set_parity(trk.bit_set_parity),
      .discard(trk.discard),
      .discard_guest(discard_guest),
      .discard_parity(trk.discard_parity),
      .pipe_busy(desc.pipe_busy),
      .old_clear(old_clear),
      .work_idle(work_idle),
      .rec_busy(rec_busy),
      .epoch_done(epoch_done),
      .parity(parity),
      .epoch(epoch),
      .draining(draining),
      .old_parity(old_parity),
      .closing_epoch(closing_epoch),
      .cut_time(cut_time),
      .pipe_clear(pipe_clear),
      .drain_done(drain_done),
      .overrun(overrun),
      .old_pending(old_pending)
  );

  // Log addresses of each guest's closing epoch. They follow the registers while the guest
  // is not draining and hold from its cut to the end of its drain, so a register write
  // during a drain never reaches the epoch's records, producer index or completion record.
  // A cut from a high lane alone takes the addresses that its side's low lane wrote in the
  // same cycle, and a timer cut the registers.
  logic [MAX_GUESTS-1:0][ADDR_W-1:4] drain_ring_base;
  logic [MAX_GUESTS-1:0][ADDR_W-1:2] drain_crec_addr;
  logic [MAX_GUESTS-1:0][ADDR_W-1:2] drain_pidx_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_ring_base <= '0;
      drain_crec_addr <= '0;
      drain_pidx_addr <= '0;
    end else begin
      for (int g = 0; g < MAX_GUESTS; g++) begin
        if (!draining[g] && timer_fire && timer_guests[g]) begin
          drain_ring_base[g] <= ring_base[g];
          drain_crec_addr[g] <= crec_addr[g];
          drain_pidx_addr[g] <= pidx_addr[g];
        end else if (!draining[g]) begin
          drain_ring_base[g] <= cut_ring_base[g];
          drain_crec_addr[g] <= cut_crec_addr[g];
          drain_pidx_addr[g] <= cut_pidx_addr[g];
        end
      end
    end
  end

  // epoch number bits [7:0] that the closing epochs' records carry
  logic [MAX_GUESTS-1:0][7:0] epoch_tag;

  always_comb begin
    for (int g = 0; g < MAX_GUESTS; g++) epoch_tag[g] = closing_epoch[g][7:0];
  end

  // core and drain with guests
  logic drain_idle;

  assign trk.ovf_sticky = ovf_sticky;
  assign trk.draining = draining;
  assign trk.old_parity = old_parity;
  assign trk.old_pending = old_pending;
  assign trk.drain_idle = drain_idle;
  assign bit_set_guest = trk.bit_set_guest;
  assign discard_guest = trk.discard_guest;

  nk_drain #(
      .GUESTS(GUESTS)
  ) u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .draining(draining),
      .old_parity(old_parity),
      .epoch_tag(epoch_tag),
      .nonempty(trk.nonempty),
      .owner(trk.owner),
      .rd_valid(trk.rd_valid),
      .rd_bin(trk.rd_bin),
      .rd_parity(trk.rd_parity),
      .rd_data_valid(trk.rd_data_valid),
      .rd_words(trk.rd_words),
      .rd_key(trk.rd_key),
      .rd_slot(trk.rd_slot),
      .clr_valid(trk.clr_valid),
      .clr_ready(trk.clr_ready),
      .clr_bin(trk.clr_bin),
      .clr_parity(trk.clr_parity),
      .clr_mask(trk.clr_mask),
      .clr_done(trk.clr_done),
      .free_valid(trk.free_valid),
      .free_ready(trk.free_ready),
      .free_bin(trk.free_bin),
      .free_key(trk.free_key),
      .free_slot(trk.free_slot),
      .free_done(trk.free_done),
      .rec_ready(rec_ready),
      .rec_push(rec_push),
      .rec_slots(rec_slots),
      .rec_count(rec_count),
      .rec_full(rec_full),
      .rec_guest(rec_guest),
      .old_clear(old_clear),
      .work_idle(work_idle),
      .idle(drain_idle)
  );

  nk_logwr #(
      .GUESTS(GUESTS),
      .RING_IDX_W(RING_IDX_W)
  ) u_logwr (
      .clk(clk),
      .rst_n(rst_n),
      .rec_ready(rec_ready),
      .rec_push(rec_push),
      .rec_slots(rec_slots),
      .rec_count(rec_count),
      .rec_full(rec_full),
      .rec_guest(rec_guest),
      .work_idle(work_idle),
      .pipe_clear(pipe_clear),
      .drain_done(drain_done),
      .draining(draining),
      .old_parity(old_parity),
      .parity(parity),
      .closing_epoch(closing_epoch),
      .cut_time(cut_time),
      .ring_base(drain_ring_base),
      .ring_mask(ring_mask),
      .ring_cons(ring_cons),
      .crec_addr(drain_crec_addr),
      .pidx_addr(drain_pidx_addr),
      .requester_id(cfg_h.bdf),
      .max_payload(cfg_h.max_payload),
      .discard(discard_counted),
      .discard_guest(discard_guest),
      .discard_parity(trk.discard_parity),
      .host_contained(host_contained),
      .lp(lp),
      .lp_request(lp_request),
      .ring_prod(ring_prod),
      .ovf_parity(ovf_parity),
      .ovf_set(ovf_set),
      .records_written(records_written),
      .records_guest(records_guest),
      .rec_busy(rec_busy),
      .epoch_done(epoch_done)
  );

  // Interrupts. Guest 0's epoch source is the 1.0 one, and guests 1 and up follow
  // IRQ_EPOCH_G1. Overflow, cut overrun and pool full are raised when their sticky status
  // rises.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= '0;
    end else begin
      irq <= '0;
      irq[int'(IRQ_EPOCH)] <= epoch_done[0];
      irq[int'(IRQ_OVERFLOW)] <= ovf_irq;
      irq[int'(IRQ_POOL_FULL)] <= pool_full_rise;
      irq[int'(IRQ_CUT_OVERRUN)] <= overrun_rise;
      for (int g = 1; g < MAX_GUESTS; g++) begin
        irq[int'(IRQ_EPOCH_G1)+g-1] <= epoch_done[g];
      end
    end
  end

endmodule
