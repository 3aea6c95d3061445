// Tracker registers: one bank per guest at RB_TRACKER + 0x100 * g and the guest set registers
// at 0x2800. Bank 0 holds the shared registers as well, which read 0 in the other banks. Every
// register channel can write in one cycle, and a byte written by several takes the value of
// the highest channel, as if the writes came in channel order. With two lanes a read sees
// the writes of every lower channel of its cycle, from both sides. The side effects of
// writes treat the two lanes of one side as one cycle apart, so a second cut of a guest
// from one side is refused, and between the sides the 1.1 rules hold.
// Writes to the timer registers reach the cut timer one cycle after they are applied, from
// registers, because the write decode arrives too late in the cycle for the timer's adders.
// The ring masks follow a RING_SIZE write one cycle later for the same reason.
module nk_trk_regs
  import nk_pkg::*;
#(
    parameter int unsigned GUESTS = MAX_GUESTS,
    parameter int unsigned RING_IDX_W = 20,
    parameter int unsigned LANES = 1
) (
    input logic clk,
    input logic rst_n,

    nk_csr_if.slave csr,

    // shared settings
    output logic enable,
    output logic [31:0] stall_limit,

    // settings per guest
    output logic [MAX_GUESTS-1:0] guest_enable,
    output logic [MAX_GUESTS-1:0] timer_guests,
    output logic [MAX_GUESTS-1:0][ADDR_W-1:4] ring_base,
    output logic [MAX_GUESTS-1:0][RING_IDX_W-1:0] ring_mask,
    output logic [MAX_GUESTS-1:0][RING_IDX_W-1:0] ring_cons,
    output logic [MAX_GUESTS-1:0][ADDR_W-1:2] crec_addr,
    output logic [MAX_GUESTS-1:0][ADDR_W-1:2] pidx_addr,

    // log addresses that a cut of this cycle takes
    output logic [MAX_GUESTS-1:0][ADDR_W-1:4] cut_ring_base,
    output logic [MAX_GUESTS-1:0][ADDR_W-1:2] cut_crec_addr,
    output logic [MAX_GUESTS-1:0][ADDR_W-1:2] cut_pidx_addr,

    // cuts, including own-enable clears, and timer controls
    output logic [MAX_GUESTS-1:0] cut_write,
    // a second cut of a guest from one side in one cycle, refused as an overrun
    output logic [MAX_GUESTS-1:0] cut_again,
    output logic timer_load,
    output logic [TIME_W-1:0] timer_load_value,
    output logic cmp_write,
    output logic [TIME_W-1:0] cmp_value,
    output logic cmp_enable_next,
    output logic [31:0] period_next,

    // state shown in the registers
    input logic init_done,
    input logic [MAX_GUESTS-1:0] draining,
    input logic [MAX_GUESTS-1:0] parity,
    input logic pool_full,
    input logic [MAX_GUESTS-1:0][RING_IDX_W-1:0] ring_prod,
    input logic [MAX_GUESTS-1:0][EPOCH_W-1:0] epoch,
    input logic [TIME_W-1:0] timer,
    input logic [TIME_W-1:0] cmp,
    input logic [MAX_GUESTS-1:0][1:0] ovf_parity,

    // status and counter events
    input logic [MAX_GUESTS-1:0] ovf_set,
    input logic [MAX_GUESTS-1:0] overrun_set,
    input logic [2:0] records_written,
    input logic [GUEST_W-1:0] records_guest,
    input logic [MAX_GUESTS-1:0] epoch_done,
    input logic park_start,
    input logic discard,
    input logic [GUEST_W-1:0] discard_guest,

    output logic [MAX_GUESTS-1:0] ovf_sticky,
    output logic ovf_irq,
    // some guest's cut overrun, and the pool-full status, go from clear to set at this edge
    output logic overrun_rise,
    output logic pool_full_rise
);

  localparam int unsigned QW_W = 5;
  localparam int unsigned BANK_QW_W = 8;
  localparam int unsigned GLOBAL_QW_W = 5;
  localparam logic [CSR_QW_ADDR_W-1:0] BLOCK_QW = CSR_QW_ADDR_W'(RB_TRACKER >> 3);
  localparam logic [CSR_QW_ADDR_W-1:0] GLOBAL_QW = CSR_QW_ADDR_W'((RB_TRACKER + 16'h0800) >> 3);
  localparam int unsigned RING_SIZE_W = RING_IDX_W + 1;
  localparam logic [MAX_GUESTS-1:0] GUESTS_USED = MAX_GUESTS'((1 << GUESTS) - 1);

  // quadword offsets in a bank; the low dword is the first name
  localparam logic [QW_W-1:0] Q_CTRL_STATUS = 5'd0;
  localparam logic [QW_W-1:0] Q_RING_BASE = 5'd1;
  localparam logic [QW_W-1:0] Q_SIZE_CONS = 5'd2;
  localparam logic [QW_W-1:0] Q_PROD = 5'd3;
  localparam logic [QW_W-1:0] Q_CREC = 5'd4;
  localparam logic [QW_W-1:0] Q_PIDX = 5'd5;
  localparam logic [QW_W-1:0] Q_CUT_EPOCH = 5'd6;
  localparam logic [QW_W-1:0] Q_TIMER = 5'd7;
  localparam logic [QW_W-1:0] Q_TIMER_LOAD = 5'd8;
  localparam logic [QW_W-1:0] Q_CMP = 5'd9;
  localparam logic [QW_W-1:0] Q_TCTRL_PERIOD = 5'd10;
  localparam logic [QW_W-1:0] Q_STALL_OVF = 5'd11;
  localparam logic [QW_W-1:0] Q_CNT_RECORDS_EPOCHS = 5'd12;
  localparam logic [QW_W-1:0] Q_CNT_POOL_DISCARD = 5'd13;
  localparam int unsigned NUM_QW = 14;

  // quadword offsets of the guest set registers
  localparam logic [QW_W-1:0] G_EN_CUT = 5'd0;
  localparam logic [QW_W-1:0] G_TIMER_OVF = 5'd1;
  localparam logic [QW_W-1:0] G_OVERRUN_DRAINING = 5'd2;
  localparam int unsigned NUM_GLOBAL_QW = 3;

  localparam logic [RING_SIZE_W-1:0] RING_SIZE_RESET = RING_SIZE_W'(16);
  localparam logic [MAX_GUESTS-1:0] GUEST_EN_RESET = MAX_GUESTS'(1);
  localparam logic [MAX_GUESTS-1:0] TIMER_GUESTS_RESET = MAX_GUESTS'(1);

  localparam int unsigned CHANNELS = NUM_SIDES * LANES;

  typedef logic [CHANNELS-1:0] chan_mask_t;
  localparam chan_mask_t ALL_CHANNELS = '1;

  // shared register state
  logic [TIME_W-1:0] load_q;
  logic load_pending;
  logic cmp_pending;
  logic [TIME_W-1:0] cmp_written;
  logic [TIME_W-1:0] cmp_reg;
  logic cmp_enable;
  logic [31:0] period;
  logic [31:0] poolfull_cnt;
  logic pool_full_sticky;

  // register state per guest
  logic [MAX_GUESTS-1:0][ADDR_W-1:0] crec_q;
  logic [MAX_GUESTS-1:0][ADDR_W-1:0] pidx_q;
  logic [MAX_GUESTS-1:0][RING_SIZE_W-1:0] ring_size;
  logic [MAX_GUESTS-1:0] overrun_sticky;
  logic [MAX_GUESTS-1:0][31:0] records_cnt;
  logic [MAX_GUESTS-1:0][31:0] epochs_cnt;
  logic [MAX_GUESTS-1:0][31:0] discard_cnt;

  assign timer_load = load_pending;
  assign timer_load_value = load_q;
  assign cmp_write = cmp_pending;
  assign cmp_value = cmp_written;
  assign cmp_enable_next = cmp_enable;
  assign period_next = period;

  // COMPARE as software sees it, with a write still on its way to the timer
  assign cmp_reg = cmp_pending ? cmp_written : cmp;

  // Write decode. Each channel's qword is decoded on its own, and every register picks its
  // bytes from all channels at once, the highest channel's byte first. The strobes are
  // gated per register rather than once per channel, which keeps each decode net small.
  logic [CHANNELS-1:0][MAX_GUESTS-1:0][NUM_QW-1:0] write_qw;
  logic [CHANNELS-1:0][MAX_GUESTS-1:0][NUM_QW-1:0][3:0] strb_lo;
  logic [CHANNELS-1:0][MAX_GUESTS-1:0][NUM_QW-1:0][3:0] strb_hi;
  logic [CHANNELS-1:0][NUM_GLOBAL_QW-1:0][3:0] gstrb_lo;
  logic [CHANNELS-1:0][NUM_GLOBAL_QW-1:0][3:0] gstrb_hi;
  logic [CHANNELS-1:0][31:0] data_lo;
  logic [CHANNELS-1:0][31:0] data_hi;

  always_comb begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      logic bank_hit;
      logic global_hit;
      bank_hit = csr.req[chan] && csr.write[chan]
          && (csr.addr[chan][CSR_QW_ADDR_W-1:BANK_QW_W] == BLOCK_QW[CSR_QW_ADDR_W-1:BANK_QW_W]);
      global_hit = csr.req[chan] && csr.write[chan]
          && (csr.addr[chan][CSR_QW_ADDR_W-1:GLOBAL_QW_W]
              == GLOBAL_QW[CSR_QW_ADDR_W-1:GLOBAL_QW_W]);
      for (int g = 0; g < MAX_GUESTS; g++) begin
        for (int q = 0; q < NUM_QW; q++) begin
          write_qw[chan][g][q] = bank_hit && (g < GUESTS)
              && csr.addr[chan][BANK_QW_W-1:QW_W] == GUEST_W'(g)
              && csr.addr[chan][QW_W-1:0] == QW_W'(q);
          strb_lo[chan][g][q] = {4{write_qw[chan][g][q]}} & csr.strb[chan][3:0];
          strb_hi[chan][g][q] = {4{write_qw[chan][g][q]}} & csr.strb[chan][7:4];
        end
      end
      for (int q = 0; q < NUM_GLOBAL_QW; q++) begin
        logic hit;
        hit = global_hit && csr.addr[chan][QW_W-1:0] == QW_W'(q);
        gstrb_lo[chan][q] = {4{hit}} & csr.strb[chan][3:0];
        gstrb_hi[chan][q] = {4{hit}} & csr.strb[chan][7:4];
      end
      data_lo[chan] = csr.wdata[chan][31:0];
      data_hi[chan] = csr.wdata[chan][63:32];
    end
  end

  // One dword of register q of bank g, low or high half of the qword, after the writes of the
  // channels in the mask. A later channel's byte wins.
  function automatic logic [31:0] pick_lo(input logic [31:0] old, input int unsigned g,
                                          input logic [QW_W-1:0] q,
                                          input chan_mask_t mask = ALL_CHANNELS);
    logic [31:0] result;
    result = old;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      for (int b = 0; b < 4; b++) begin
        if (mask[chan] && strb_lo[chan][g][q][b]) result[8*b+:8] = data_lo[chan][8*b+:8];
      end
    end
    return result;
  endfunction

  function automatic logic [31:0] pick_hi(input logic [31:0] old, input int unsigned g,
                                          input logic [QW_W-1:0] q,
                                          input chan_mask_t mask = ALL_CHANNELS);
    logic [31:0] result;
    result = old;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      for (int b = 0; b < 4; b++) begin
        if (mask[chan] && strb_hi[chan][g][q][b]) result[8*b+:8] = data_hi[chan][8*b+:8];
      end
    end
    return result;
  endfunction

  // one bit of the low half of a bank register
  function automatic logic pick_bit(input logic old, input int unsigned g, input logic [QW_W-1:0] q,
                                    input int unsigned bit_idx,
                                    input chan_mask_t mask = ALL_CHANNELS);
    logic result;
    result = old;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (mask[chan] && strb_lo[chan][g][q][bit_idx/8]) result = data_lo[chan][bit_idx];
    end
    return result;
  endfunction

  // guest set register bits, all in byte 0 of the low dword
  function automatic logic [MAX_GUESTS-1:0] pick_guests_lo(input logic [MAX_GUESTS-1:0] old,
                                                           input logic [QW_W-1:0] q,
                                                           input chan_mask_t mask = ALL_CHANNELS);
    logic [MAX_GUESTS-1:0] merged;
    merged = old;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (mask[chan] && gstrb_lo[chan][q][0]) merged = data_lo[chan][MAX_GUESTS-1:0];
    end
    return merged & GUESTS_USED;
  endfunction

  // any byte of register q of bank g written by a channel of the mask
  function automatic logic any_lo(input int unsigned g, input logic [QW_W-1:0] q,
                                  input chan_mask_t mask = ALL_CHANNELS);
    logic hit;
    hit = 1'b0;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (mask[chan] && strb_lo[chan][g][q] != '0) hit = 1'b1;
    end
    return hit;
  endfunction

  function automatic logic any_hi(input int unsigned g, input logic [QW_W-1:0] q,
                                  input chan_mask_t mask = ALL_CHANNELS);
    logic hit;
    hit = 1'b0;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (mask[chan] && strb_hi[chan][g][q] != '0) hit = 1'b1;
    end
    return hit;
  endfunction

  // shared settings, in bank 0
  logic enable_n;
  logic [31:0] stall_limit_n;
  logic [TIME_W-1:0] load_n;
  logic [TIME_W-1:0] cmp_n;
  logic [31:0] period_n;
  logic cmp_enable_n;
  logic load_write;
  logic cmp_update;
  logic poolfull_clear;
  logic pool_full_clear;

  always_comb begin
    enable_n = pick_bit(enable, 0, Q_CTRL_STATUS, 0);
    load_n = {pick_hi(load_q[63:32], 0, Q_TIMER_LOAD), pick_lo(load_q[31:0], 0, Q_TIMER_LOAD)};
    cmp_n = {pick_hi(cmp_reg[63:32], 0, Q_CMP), pick_lo(cmp_reg[31:0], 0, Q_CMP)};
    cmp_enable_n = pick_bit(cmp_enable, 0, Q_TCTRL_PERIOD, 0);
    period_n = pick_hi(period, 0, Q_TCTRL_PERIOD);
    stall_limit_n = pick_lo(stall_limit, 0, Q_STALL_OVF);

    load_write = any_hi(0, Q_TIMER_LOAD);
    cmp_update = any_lo(0, Q_CMP) || any_hi(0, Q_CMP);
    poolfull_clear = any_lo(0, Q_CNT_POOL_DISCARD);

    pool_full_clear = 1'b0;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (strb_hi[chan][0][Q_STALL_OVF][0] && data_hi[chan][4]) pool_full_clear = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      stall_limit <= '0;
      load_q <= '0;
      load_pending <= 1'b0;
      cmp_pending <= 1'b0;
      cmp_written <= '0;
      period <= '0;
      cmp_enable <= 1'b0;
      poolfull_cnt <= '0;
      pool_full_sticky <= 1'b0;
    end else begin
      enable <= enable_n;
      stall_limit <= stall_limit_n;
      load_q <= load_n;
      load_pending <= load_write;
      cmp_pending <= cmp_update;
      cmp_written <= cmp_n;
      period <= period_n;
      cmp_enable <= cmp_enable_n;
      poolfull_cnt <= poolfull_clear ? 32'(park_start) : poolfull_cnt + 32'(park_start);
      pool_full_sticky <= park_start || (pool_full_sticky && !pool_full_clear);
    end
  end

  assign pool_full_rise = park_start && (!pool_full_sticky || pool_full_clear);

  // Guest set registers. Clearing an own enable cuts the guest, and while the guest drains
  // the clear is refused and the bit stays set, as nk_epoch refuses the cut in that cycle.
  // The lanes of a side are taken in order, so a clear after the low lane's cut of the same
  // guest is refused like a clear during a drain. When the chassis writes GUEST_EN, the
  // host's GUEST_EN writes of the cycle have no effect, as in 1.1.
  logic [NUM_SIDES-1:0][LANES:0][MAX_GUESTS-1:0] en_seq;
  logic [NUM_SIDES-1:0][LANES-1:0][MAX_GUESTS-1:0] en_clear;
  logic [NUM_SIDES-1:0][LANES-1:0][MAX_GUESTS-1:0] lane_cut;
  logic [NUM_SIDES-1:0][LANES-1:0][MAX_GUESTS-1:0] attempt;
  logic chassis_en_write;
  logic [MAX_GUESTS-1:0] bank_cut[CHANNELS];
  logic [MAX_GUESTS-1:0] enable_clear;
  logic [MAX_GUESTS-1:0] timer_guests_n;

  always_comb begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      for (int g = 0; g < MAX_GUESTS; g++) begin
        bank_cut[chan][g] = strb_lo[chan][g][Q_CUT_EPOCH][0] && data_lo[chan][0];
      end
    end

    chassis_en_write = 1'b0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      logic [MAX_GUESTS-1:0] cut_so_far;
      en_seq[side][0] = guest_enable;
      cut_so_far = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        int chan;
        logic [MAX_GUESTS-1:0] value;
        chan = side * LANES + lane;
        value = data_lo[chan][MAX_GUESTS-1:0] & GUESTS_USED;
        en_clear[side][lane] = '0;
        en_seq[side][lane+1] = en_seq[side][lane];
        if (gstrb_lo[chan][G_EN_CUT][0]) begin
          en_clear[side][lane] = en_seq[side][lane] & ~value;
          en_seq[side][lane+1] = value | (en_clear[side][lane] & (draining | cut_so_far));
          if (side == int'(SIDE_C)) chassis_en_write = 1'b1;
        end
        lane_cut[side][lane] = bank_cut[chan];
        if (gstrb_hi[chan][G_EN_CUT][0]) begin
          lane_cut[side][lane] = lane_cut[side][lane] | (data_hi[chan][MAX_GUESTS-1:0] & GUESTS_USED);
        end
        cut_so_far = cut_so_far | lane_cut[side][lane] | en_clear[side][lane];
      end
    end

    enable_clear = '0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        attempt[side][lane] = lane_cut[side][lane];
        if (side != int'(SIDE_H) || !chassis_en_write) begin
          attempt[side][lane] = attempt[side][lane] | en_clear[side][lane];
          enable_clear = enable_clear | en_clear[side][lane];
        end
      end
    end

    timer_guests_n = pick_guests_lo(timer_guests, G_TIMER_OVF);
  end

  // a cut from either lane of either side is one cut; a second from the same side is refused
  always_comb begin
    cut_write = '0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        cut_write = cut_write | attempt[side][lane];
      end
    end
  end

  if (LANES > 1) begin : g_cut_again
    always_comb begin
      cut_again = '0;
      for (int side = 0; side < NUM_SIDES; side++) begin
        cut_again = cut_again | (attempt[side][0] & attempt[side][LANES-1]);
      end
    end
  end else begin : g_cut_once
    assign cut_again = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guest_enable <= GUEST_EN_RESET;
      timer_guests <= TIMER_GUESTS_RESET;
    end else begin
      guest_enable <= chassis_en_write ? en_seq[SIDE_C][LANES] : en_seq[SIDE_H][LANES];
      timer_guests <= timer_guests_n;
    end
  end

  // Sticky status and its interrupts. A hardware set wins over a clear in the same cycle, and
  // such a set raises the interrupt again, as a doorbell rung in the cycle of its clear does.
  logic [MAX_GUESTS-1:0] ovf_cleared;
  logic [MAX_GUESTS-1:0] overrun_cleared;
  logic [MAX_GUESTS-1:0] ovf_rise;
  logic [MAX_GUESTS-1:0] overrun_guest_rise;

  assign ovf_rise = ovf_set & (~ovf_sticky | ovf_cleared);
  assign overrun_guest_rise = overrun_set & (~overrun_sticky | overrun_cleared);
  assign overrun_rise = overrun_guest_rise != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ovf_irq <= 1'b0;
    end else begin
      ovf_irq <= ovf_rise != '0;
    end
  end

  // Guest banks. The record count comes late from the log writer, so only the low three bits
  // add it in its cycle. Their carry is registered and joins the upper bits one cycle later,
  // and a read adds a carry still on its way, so the count reads exactly as a plain sum
  // would. Synthesis folds a carry that selects the upper bits or the upper bits plus one back
  // into one slow incrementer, which is why the carry waits in a register.
  localparam int unsigned REC_LO_W = 3;

  // The cut addresses follow the lane rule: a cut in a high lane takes the addresses that its
  // side's low lane wrote. Views 1 and 2 are those addresses for the host and chassis, and
  // view 0 is the next value of every address register.
  localparam int unsigned VIEWS = (LANES > 1) ? NUM_SIDES + 1 : 1;

  logic [VIEWS-1:0][MAX_GUESTS-1:0][ADDR_W-1:4] ring_base_after;
  logic [VIEWS-1:0][MAX_GUESTS-1:0][ADDR_W-1:0] crec_after;
  logic [VIEWS-1:0][MAX_GUESTS-1:0][ADDR_W-1:0] pidx_after;

  function automatic logic wrote_qw(input int unsigned g, input logic [QW_W-1:0] q,
                                    input chan_mask_t mask);
    logic hit;
    hit = 1'b0;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (mask[chan] && write_qw[chan][g][int'(q)]) hit = 1'b1;
    end
    return hit;
  endfunction

  for (genvar g = 0; g < MAX_GUESTS; g++) begin : g_bank
    if (g < GUESTS) begin : g_used
      logic ovf_clear;
      logic overrun_clear;
      logic [2:0] cnt_clear;
      logic [ADDR_W-1:4] ring_base_n;
      logic [RING_SIZE_W-1:0] ring_size_n;
      logic [RING_IDX_W-1:0] ring_cons_n;
      logic [ADDR_W-1:0] crec_n;
      logic [ADDR_W-1:0] pidx_n;
      logic [2:0] records_add;
      logic discard_add;
      logic [REC_LO_W-1:0] records_lo;
      logic [31:REC_LO_W] records_hi;
      logic records_carry;
      logic [REC_LO_W:0] records_lo_sum;

      for (genvar view = 0; view < VIEWS; view++) begin : g_view
        // view 1 + side takes the writes of that side's low lane alone
        localparam chan_mask_t VIEW_MASK =
            (view == 0) ? ALL_CHANNELS : chan_mask_t'(1) << ((view - 1) * LANES);

        always_comb begin
          chan_mask_t mask;
          mask = VIEW_MASK;
          ring_base_after[view][g][31:4] =
              28'(pick_lo({ring_base[g][31:4], 4'd0}, g, Q_RING_BASE, mask) >> 4);
          ring_base_after[view][g][63:32] = pick_hi(ring_base[g][63:32], g, Q_RING_BASE, mask);

          crec_after[view][g] = crec_q[g];
          if (wrote_qw(g, Q_CREC, mask)) begin
            crec_after[view][g][31:0]  = pick_lo(crec_q[g][31:0], g, Q_CREC, mask) & 32'hFFFF_FFE0;
            crec_after[view][g][63:32] = pick_hi(crec_q[g][63:32], g, Q_CREC, mask);
          end
          pidx_after[view][g] = pidx_q[g];
          if (wrote_qw(g, Q_PIDX, mask)) begin
            pidx_after[view][g][31:0]  = pick_lo(pidx_q[g][31:0], g, Q_PIDX, mask) & 32'hFFFF_FFFC;
            pidx_after[view][g][63:32] = pick_hi(pidx_q[g][63:32], g, Q_PIDX, mask);
          end

        end
      end

      always_comb begin
        ring_base_n = ring_base_after[0][g];
        ring_size_n = RING_SIZE_W'(pick_lo(32'(ring_size[g]), g, Q_SIZE_CONS));
        ring_cons_n = RING_IDX_W'(pick_hi(32'(ring_cons[g]), g, Q_SIZE_CONS));
        crec_n = crec_after[0][g];
        pidx_n = pidx_after[0][g];

        ovf_clear = 1'b0;
        overrun_clear = 1'b0;
        cnt_clear = '0;
        for (int chan = 0; chan < CHANNELS; chan++) begin
          if (strb_hi[chan][g][Q_STALL_OVF][0] && data_hi[chan][0]) ovf_clear = 1'b1;
          if (strb_hi[chan][g][Q_STALL_OVF][0] && data_hi[chan][1]) overrun_clear = 1'b1;
          if (strb_lo[chan][g][Q_CNT_RECORDS_EPOCHS] != '0) cnt_clear[0] = 1'b1;
          if (strb_hi[chan][g][Q_CNT_RECORDS_EPOCHS] != '0) cnt_clear[1] = 1'b1;
          if (strb_hi[chan][g][Q_CNT_POOL_DISCARD] != '0) cnt_clear[2] = 1'b1;
        end
      end

      assign crec_addr[g] = {crec_q[g][ADDR_W-1:5], 3'd0};
      assign pidx_addr[g] = pidx_q[g][ADDR_W-1:2];
      assign ovf_cleared[g] = ovf_clear;
      assign overrun_cleared[g] = overrun_clear;

      // settings
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          ring_base[g] <= '0;
          ring_size[g] <= RING_SIZE_RESET;
          ring_mask[g] <= RING_IDX_W'(RING_SIZE_RESET - 1'b1);
          ring_cons[g] <= '0;
          crec_q[g] <= '0;
          pidx_q[g] <= '0;
        end else begin
          ring_base[g] <= ring_base_n;
          ring_size[g] <= ring_size_n;
          ring_mask[g] <= RING_IDX_W'(ring_size[g] - 1'b1);
          ring_cons[g] <= ring_cons_n;
          crec_q[g] <= crec_n;
          pidx_q[g] <= pidx_n;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          ovf_sticky[g] <= 1'b0;
          overrun_sticky[g] <= 1'b0;
        end else begin
          ovf_sticky[g] <= ovf_set[g] || (ovf_sticky[g] && !ovf_clear);
          overrun_sticky[g] <= overrun_set[g] || (overrun_sticky[g] && !overrun_clear);
        end
      end

      // counters; a write clears, and an event of the same cycle counts after the clear
      assign records_add = (records_guest == GUEST_W'(g)) ? records_written : 3'd0;
      assign discard_add = discard && (discard_guest == GUEST_W'(g));
      assign records_lo_sum = {1'b0, records_lo} + (REC_LO_W + 1)'(records_add);
      assign records_cnt[g] = {records_hi + (32 - REC_LO_W)'(records_carry), records_lo};

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          records_lo <= '0;
          records_hi <= '0;
          records_carry <= 1'b0;
          epochs_cnt[g] <= '0;
          discard_cnt[g] <= '0;
        end else begin
          if (cnt_clear[0]) begin
            records_lo <= records_add;
            records_hi <= '0;
            records_carry <= 1'b0;
          end else begin
            records_lo <= records_lo_sum[REC_LO_W-1:0];
            records_hi <= records_hi + (32 - REC_LO_W)'(records_carry);
            records_carry <= records_lo_sum[REC_LO_W];
          end
          epochs_cnt[g]  <= cnt_clear[1] ? 32'(epoch_done[g]) : epochs_cnt[g] + 32'(epoch_done[g]);
          discard_cnt[g] <= cnt_clear[2] ? 32'(discard_add) : discard_cnt[g] + 32'(discard_add);
        end
      end
    end else begin : g_unused
      for (genvar view = 0; view < VIEWS; view++) begin : g_view
        assign ring_base_after[view][g] = '0;
        assign crec_after[view][g] = '0;
        assign pidx_after[view][g] = '0;
      end
      assign ring_base[g] = '0;
      assign ring_size[g] = RING_SIZE_RESET;
      assign ring_mask[g] = RING_IDX_W'(RING_SIZE_RESET - 1'b1);
      assign ring_cons[g] = '0;
      assign crec_q[g] = '0;
      assign pidx_q[g] = '0;
      assign crec_addr[g] = '0;
      assign pidx_addr[g] = '0;
      assign ovf_sticky[g] = 1'b0;
      assign overrun_sticky[g] = 1'b0;
      assign ovf_cleared[g] = 1'b0;
      assign overrun_cleared[g] = 1'b0;
      assign records_cnt[g] = '0;
      assign epochs_cnt[g] = '0;
      assign discard_cnt[g] = '0;
    end
  end

  if (LANES > 1) begin : g_cut_addresses
    // log addresses for a cut: those of the first cutting channel's side and lane
    always_comb begin
      cut_ring_base = ring_base;
      cut_crec_addr = crec_addr;
      cut_pidx_addr = pidx_addr;
      for (int g = 0; g < MAX_GUESTS; g++) begin
        for (int side = NUM_SIDES - 1; side >= 0; side--) begin
          if (attempt[side][0][g]) begin
            cut_ring_base[g] = ring_base[g];
            cut_crec_addr[g] = crec_addr[g];
            cut_pidx_addr[g] = pidx_addr[g];
          end else if (attempt[side][LANES-1][g]) begin
            cut_ring_base[g] = ring_base_after[side+1][g];
            cut_crec_addr[g] = {crec_after[side+1][g][ADDR_W-1:5], 3'd0};
            cut_pidx_addr[g] = pidx_after[side+1][g][ADDR_W-1:2];
          end
        end
      end
    end
  end else begin : g_one_view
    assign cut_ring_base = ring_base;
    assign cut_crec_addr = crec_addr;
    assign cut_pidx_addr = pidx_addr;
  end

  // Guest state as each channel's read finds it. In the x16 build a read sees the cuts,
  // own-enable writes and status clears of every lower channel of its cycle, with the cycle's
  // side rules applied to those channels alone, but not the hardware events of the cycle.
  // With one lane every read sees the state before the cycle's writes.
  logic [CHANNELS-1:0][MAX_GUESTS-1:0] enable_seen;
  logic [CHANNELS-1:0][MAX_GUESTS-1:0] draining_seen;
  logic [CHANNELS-1:0][MAX_GUESTS-1:0] parity_seen;
  logic [CHANNELS-1:0][MAX_GUESTS-1:0][EPOCH_W-1:0] epoch_seen;
  logic [CHANNELS-1:0][MAX_GUESTS-1:0] ovf_seen;
  logic [CHANNELS-1:0][MAX_GUESTS-1:0] overrun_seen;
  logic [CHANNELS-1:0] pool_full_seen;

  if (LANES > 1) begin : g_seen_lower
    logic [CHANNELS-1:0][MAX_GUESTS-1:0] cut_seen;
    logic [CHANNELS-1:0][MAX_GUESTS-1:0] refused_seen;
    logic [CHANNELS-1:0][MAX_GUESTS-1:0] ovf_clear_seen;
    logic [CHANNELS-1:0][MAX_GUESTS-1:0] overrun_clear_seen;
    logic [CHANNELS-1:0] pool_full_clear_seen;

    always_comb begin
      for (int chan = 0; chan < CHANNELS; chan++) begin
        enable_seen[chan] = guest_enable;
        cut_seen[chan] = '0;
        refused_seen[chan] = '0;
        ovf_clear_seen[chan] = '0;
        overrun_clear_seen[chan] = '0;
        pool_full_clear_seen[chan] = 1'b0;
      end
      for (int chan = 1; chan < CHANNELS; chan++) begin
        int side;
        int lane;
        logic chassis_wrote;
        logic [NUM_SIDES-1:0][MAX_GUESTS-1:0] side_cuts;
        side = chan / LANES;
        lane = chan % LANES;

        // the chassis's own GUEST_EN writes replace the host's, as in the cycle's outcome
        chassis_wrote = 1'b0;
        if (side == int'(SIDE_C)) begin
          for (int low = 0; low < lane; low++) begin
            if (gstrb_lo[int'(SIDE_C)*LANES+low][G_EN_CUT][0]) chassis_wrote = 1'b1;
          end
        end
        if (side == int'(SIDE_H)) enable_seen[chan] = en_seq[SIDE_H][lane];
        else if (chassis_wrote) enable_seen[chan] = en_seq[SIDE_C][lane];
        else enable_seen[chan] = en_seq[SIDE_H][LANES];

        side_cuts = '0;
        for (int lower = 0; lower < chan; lower++) begin
          logic [MAX_GUESTS-1:0] tried;
          tried = lane_cut[lower/LANES][lower%LANES];
          if (lower / LANES != int'(SIDE_H) || !chassis_wrote) begin
            tried = tried | en_clear[lower/LANES][lower%LANES];
          end
          refused_seen[chan] = refused_seen[chan] | (tried & side_cuts[lower/LANES]);
          side_cuts[lower/LANES] = side_cuts[lower/LANES] | tried;
          cut_seen[chan] = cut_seen[chan] | tried;
          for (int g = 0; g < MAX_GUESTS; g++) begin
            if (strb_hi[lower][g][Q_STALL_OVF][0]) begin
              ovf_clear_seen[chan][g] = ovf_clear_seen[chan][g] | data_hi[lower][0];
              overrun_clear_seen[chan][g] = overrun_clear_seen[chan][g] | data_hi[lower][1];
            end
          end
          if (strb_hi[lower][0][Q_STALL_OVF][0]) begin
            pool_full_clear_seen[chan] = pool_full_clear_seen[chan] | data_hi[lower][4];
          end
        end
        refused_seen[chan] = refused_seen[chan] | (cut_seen[chan] & draining);
      end
    end

    // the epoch after a cut, added from the flops so that no adder follows the write decode
    logic [MAX_GUESTS-1:0][EPOCH_W-1:0] epoch_next;

    always_comb begin
      for (int g = 0; g < MAX_GUESTS; g++) epoch_next[g] = epoch[g] + 1'b1;
    end

    always_comb begin
      for (int chan = 0; chan < CHANNELS; chan++) begin
        logic [MAX_GUESTS-1:0] taken;
        taken = cut_seen[chan] & ~draining;
        draining_seen[chan] = (draining | cut_seen[chan]) & GUESTS_USED;
        parity_seen[chan] = parity ^ taken;
        for (int g = 0; g < MAX_GUESTS; g++) begin
          epoch_seen[chan][g] = taken[g] ? epoch_next[g] : epoch[g];
        end
        ovf_seen[chan] = ovf_sticky & ~ovf_clear_seen[chan];
        overrun_seen[chan] = (overrun_sticky & ~overrun_clear_seen[chan]) | refused_seen[chan];
        pool_full_seen[chan] = pool_full_sticky && !pool_full_clear_seen[chan];
      end
    end
  end else begin : g_seen_before
    always_comb begin
      for (int chan = 0; chan < CHANNELS; chan++) begin
        enable_seen[chan] = guest_enable;
        draining_seen[chan] = draining & GUESTS_USED;
        parity_seen[chan] = parity;
        epoch_seen[chan] = epoch;
        ovf_seen[chan] = ovf_sticky;
        overrun_seen[chan] = overrun_sticky;
        pool_full_seen[chan] = pool_full_sticky;
      end
    end
  end

  // Register reads, before the forwarding below
  function automatic logic [63:0] read_bank(input logic [GUEST_W-1:0] g, input logic [QW_W-1:0] qw,
                                            input int unsigned chan);
    logic shared;
    logic [31:0] status;
    shared = (g == '0);
    status = {28'd0, pool_full, parity_seen[chan][g], draining_seen[chan][g], init_done};
    case (qw)
      Q_CTRL_STATUS: return {status, 31'd0, shared && enable};
      Q_RING_BASE: return {ring_base[g], 4'd0};
      Q_SIZE_CONS: return {32'(ring_cons[g]), 32'(ring_size[g])};
      Q_PROD: return {32'd0, 32'(ring_prod[g])};
      Q_CREC: return crec_q[g];
      Q_PIDX: return pidx_q[g];
      Q_CUT_EPOCH: return {epoch_seen[chan][g], 32'd0};
      Q_TIMER: return shared ? timer : '0;
      Q_TIMER_LOAD: return shared ? load_q : '0;
      Q_CMP: return shared ? cmp_reg : '0;
      Q_TCTRL_PERIOD: return shared ? {period, 31'd0, cmp_enable} : '0;
      Q_STALL_OVF: begin
        return {
          27'd0,
          shared && pool_full_seen[chan],
          ovf_parity[g],
          overrun_seen[chan][g],
          ovf_seen[chan][g],
          shared ? stall_limit : 32'd0
        };
      end
      Q_CNT_RECORDS_EPOCHS: return {epochs_cnt[g], records_cnt[g]};
      Q_CNT_POOL_DISCARD: return {discard_cnt[g], shared ? poolfull_cnt : 32'd0};
      default: return '0;
    endcase
  endfunction

  function automatic logic [63:0] read_global(input logic [QW_W-1:0] qw, input int unsigned chan);
    case (qw)
      G_EN_CUT: return {32'd0, 24'd0, enable_seen[chan]};
      G_TIMER_OVF: return {24'd0, ovf_seen[chan], 24'd0, timer_guests};
      G_OVERRUN_DRAINING: return {24'd0, draining_seen[chan], 24'd0, overrun_seen[chan]};
      default: return '0;
    endcase
  endfunction

  logic [CHANNELS-1:0] bank_read;
  logic [CHANNELS-1:0] global_read;
  logic [CHANNELS-1:0][63:0] read_word;
  logic [CHANNELS-1:0][63:0] seen_word;

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_read
    logic [GUEST_W-1:0] bank;
    logic [QW_W-1:0] qw;
    logic [63:0] word;

    assign bank = csr.addr[chan][BANK_QW_W-1:QW_W];
    assign qw = csr.addr[chan][QW_W-1:0];
    assign bank_read[chan] = csr.req[chan] && !csr.write[chan] && (32'(bank) < GUESTS)
        && (csr.addr[chan][CSR_QW_ADDR_W-1:BANK_QW_W] == BLOCK_QW[CSR_QW_ADDR_W-1:BANK_QW_W]);
    assign global_read[chan] = csr.req[chan] && !csr.write[chan]
        && (csr.addr[chan][CSR_QW_ADDR_W-1:GLOBAL_QW_W] == GLOBAL_QW[CSR_QW_ADDR_W-1:GLOBAL_QW_W]);

    always_comb begin
      word = '0;
      if (bank_read[chan]) word = read_bank(bank, qw, chan);
      else if (global_read[chan]) word = read_global(qw, chan);
    end

    assign read_word[chan] = word;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        csr.rdata[chan] <= '0;
      end else begin
        csr.rdata[chan] <= seen_word[chan];
      end
    end
  end

  if (LANES > 1) begin : g_forward
    // Bits of a register that a write stores as written, and its dwords that any write clears
    // (the counters). The other bits are read-only or handled above.
    typedef struct packed {
      logic [63:0] stored;
      logic [1:0]  cleared;
    } fwd_rule_t;

    function automatic fwd_rule_t bank_rule(input logic shared, input logic [QW_W-1:0] qw);
      fwd_rule_t rule;
      rule = '0;
      case (qw)
        Q_CTRL_STATUS: rule.stored = {63'd0, shared};
        Q_RING_BASE: rule.stored = 64'hFFFF_FFFF_FFFF_FFF0;
        Q_SIZE_CONS: rule.stored = {32'((64'd1 << RING_IDX_W) - 1), 32'((64'd1 << RING_SIZE_W) - 1)};
        Q_CREC: rule.stored = 64'hFFFF_FFFF_FFFF_FFE0;
        Q_PIDX: rule.stored = 64'hFFFF_FFFF_FFFF_FFFC;
        Q_TIMER_LOAD, Q_CMP: rule.stored = {64{shared}};
        Q_TCTRL_PERIOD: rule.stored = {{32{shared}}, 31'd0, shared};
        Q_STALL_OVF: rule.stored = {32'd0, {32{shared}}};
        Q_CNT_RECORDS_EPOCHS, Q_CNT_POOL_DISCARD: rule.cleared = 2'b11;
        default: ;
      endcase
      return rule;
    endfunction

    function automatic fwd_rule_t global_rule(input logic [QW_W-1:0] qw);
      fwd_rule_t rule;
      rule = '0;
      if (qw == G_TIMER_OVF) rule.stored = {56'd0, GUESTS_USED};
      return rule;
    endfunction

    // Bytes that lower channels wrote to the quadword a channel reads, the highest channel's
    // byte first. Only the address compare and this select sit beside the register read, and
    // the rule masks above decide afterwards which bits the bytes replace.
    for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_chan
      logic [ 7:0] fwd_strb;
      logic [63:0] fwd_data;
      logic [63:0] replaced;
      logic [63:0] word;
      fwd_rule_t rule;

      always_comb begin
        fwd_strb = '0;
        fwd_data = '0;
        for (int lower = 0; lower < chan; lower++) begin
          if (csr.req[lower] && csr.write[lower] && csr.addr[lower] == csr.addr[chan]) begin
            for (int b = 0; b < 8; b++) begin
              if (csr.strb[lower][b]) begin
                fwd_strb[b] = 1'b1;
                fwd_data[8*b+:8] = csr.wdata[lower][8*b+:8];
              end
            end
          end
        end
      end

      always_comb begin
        rule = '0;
        if (bank_read[chan]) begin
          rule = bank_rule(csr.addr[chan][BANK_QW_W-1:QW_W] == '0, csr.addr[chan][QW_W-1:0]);
        end else if (global_read[chan]) begin
          rule = global_rule(csr.addr[chan][QW_W-1:0]);
        end

        for (int b = 0; b < 8; b++) replaced[8*b+:8] = rule.stored[8*b+:8] & {8{fwd_strb[b]}};
        word = (read_word[chan] & ~replaced) | (fwd_data & replaced);
        if (rule.cleared[0] && fwd_strb[3:0] != '0) word[31:0] = '0;
        if (rule.cleared[1] && fwd_strb[7:4] != '0) word[63:32] = '0;
      end

      assign seen_word[chan] = word;
    end
  end else begin : g_no_forward
    assign seen_word = read_word;
  end

endmodule
