// Unit testbench of the tracker control, with the guest core and drain stand-ins behind
// nk_trk_if
`timescale 1ns / 1ps
module tb #(
    parameter bit X16_EN = 0
);
  import nk_pkg::*;
  import tb_trk_model_pkg::*;

  localparam int unsigned LANES = X16_EN ? 2 : 1;
  localparam int unsigned CHANNELS = NUM_SIDES * LANES;

  localparam int unsigned PIPE_FP_CYCLE = 6;
  localparam int unsigned PIPE_PEND_CYCLE = 4;
  localparam longint unsigned SLOT_BYTES = 16;

  // register offsets in the tracker block
  localparam int unsigned R_CTRL = 'h00;
  localparam int unsigned R_STATUS = 'h04;
  localparam int unsigned R_BASE_LO = 'h08;
  localparam int unsigned R_BASE_HI = 'h0C;
  localparam int unsigned R_SIZE = 'h10;
  localparam int unsigned R_CONS = 'h14;
  localparam int unsigned R_PROD = 'h18;
  localparam int unsigned R_CREC_LO = 'h20;
  localparam int unsigned R_CREC_HI = 'h24;
  localparam int unsigned R_PIDX_LO = 'h28;
  localparam int unsigned R_PIDX_HI = 'h2C;
  localparam int unsigned R_CUT = 'h30;
  localparam int unsigned R_EPOCH = 'h34;
  localparam int unsigned R_TIMER_LO = 'h38;
  localparam int unsigned R_LOAD_LO = 'h40;
  localparam int unsigned R_LOAD_HI = 'h44;
  localparam int unsigned R_CMP_LO = 'h48;
  localparam int unsigned R_CMP_HI = 'h4C;
  localparam int unsigned R_TCTRL = 'h50;
  localparam int unsigned R_PERIOD = 'h54;
  localparam int unsigned R_STALL = 'h58;
  localparam int unsigned R_OVF = 'h5C;
  localparam int unsigned R_RECORDS = 'h60;
  localparam int unsigned R_EPOCHS = 'h64;
  localparam int unsigned R_POOLFULL = 'h68;
  localparam int unsigned R_DISCARD = 'h6C;
  localparam int unsigned BANK_STRIDE = 'h100;
  localparam int unsigned R_GUEST_EN = 'h800;
  localparam int unsigned R_GUEST_CUT = 'h804;
  localparam int unsigned R_TIMER_GUESTS = 'h808;
  localparam int unsigned R_GUEST_OVF = 'h80C;
  localparam int unsigned R_GUEST_OVERRUN = 'h810;
  localparam int unsigned R_GUEST_DRAINING = 'h814;
  localparam int unsigned GUESTS = MAX_GUESTS;

  // register of a guest's bank
  function automatic int unsigned bank(int unsigned g, int unsigned offset);
    return BANK_STRIDE * g + offset;
  endfunction

  function automatic int unsigned epoch_source(int unsigned g);
    return (g == 0) ? int'(IRQ_EPOCH) : int'(IRQ_EPOCH_G1) + g - 1;
  endfunction

  logic clk;
  logic rst_n;
  cfg_side_t cfg_h;
  logic host_contained;
  logic [MAX_GUESTS-1:0] epoch_parity;
  logic [MAX_GUESTS-1:0] track_enable;
  logic init_done;
  logic desc_left;
  logic [NUM_IRQ_SRC-1:0] irq;

  nk_desc_if #(.LANES(LANES)) desc ();
  nk_csr_if #(.LANES(LANES)) csr ();
  nk_qwr_if lp ();
  logic lp_request;

  nk_tracker #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .desc(desc),
      .epoch_parity(epoch_parity),
      .track_enable(track_enable),
      .desc_left(desc_left),
      .csr(csr),
      .cfg_h(cfg_h),
      .host_contained(host_contained),
      .lp(lp),
      .lp_request(lp_request),
      .irq(irq),
      .init_done(init_done)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  trk_model model;
  host_memory mem;
  string test_name;
  int unsigned errors;
  int unsigned cycle;
  int unsigned watchdog_cycles;

  function automatic void fail(string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------------------
  // knobs
  int unsigned load_pct;
  int unsigned lp_ready_pct;
  int unsigned bad_pct;
  int unsigned max_beats;
  bit traffic_on;
  bit consume;
  bit exact;
  bit ring_pressure;
  // a region is {guest, window, region}
  bit [GUEST_W+KEY_W-1:0] regions[$];
  int unsigned words_per_region;  // 0 for any word
  int unsigned test_guests[$];

  // ring and record addresses that setup writes, while the checks take them from the model
  longint unsigned ring_base[MAX_GUESTS];
  int unsigned ring_size[MAX_GUESTS];
  longint unsigned crec_addr[MAX_GUESTS];
  longint unsigned pidx_addr[MAX_GUESTS];

  // ---------------------------------------------------------------------------------------
  // register channels
  typedef struct {
    bit write;
    int unsigned offset;
    bit [63:0] data;
    bit wide;  // both dwords of the quadword
    bit timed;
    longint unsigned at_timer;
  } csr_op_t;

  // One queue per register channel, side * LANES + lane. The tasks below that name a side
  // use its low lane, and the queues of one side's two lanes are popped in the same cycle,
  // so two operations posted together reach the tracker in one cycle.
  csr_op_t csr_queue[CHANNELS][$];
  bit [CHANNELS-1:0] read_issued;
  bit [CHANNELS-1:0] read_returning;
  bit [31:0] read_result[CHANNELS][$];
  bit [CHANNELS-1:0] read_hi;
  bit [CHANNELS-1:0] read_hi_q;

  // what the register read reference expects of each read on its way back
  typedef struct {
    bit [63:0] value;
    bit [63:0] care;
    int unsigned offset;
  } read_expect_t;

  read_expect_t read_expect[CHANNELS][$];

  function automatic int chan_of(int side, int lane = 0);
    return side * LANES + lane;
  endfunction

  // called at each edge after the model step, so model.timer is the coming cycle's timer
  task automatic csr_drive();
    for (int chan = 0; chan < CHANNELS; chan++) begin
      csr.req[chan] <= 1'b0;
      csr.write[chan] <= 1'b0;
      read_issued[chan] <= 1'b0;
      read_returning[chan] <= read_issued[chan];
      if (read_returning[chan]) begin
        read_result[chan].push_back(
            read_hi_q[chan] ? csr.rdata[chan][63:32] : csr.rdata[chan][31:0]);
        if (read_expect[chan].size() == 0) begin
          fail($sformatf("channel %0d returned a read that the model did not see", chan));
        end else begin
          read_expect_t e;
          e = read_expect[chan].pop_front();
          if (((csr.rdata[chan] ^ e.value) & e.care) != 0)
            fail($sformatf("channel %0d read %h at offset %h, expected %h in the bits %h", chan,
                           csr.rdata[chan], e.offset, e.value, e.care));
        end
      end
      read_hi_q[chan] <= read_hi[chan];
      if (rst_n && csr_queue[chan].size() > 0
          && (!csr_queue[chan][0].timed || csr_queue[chan][0].at_timer == model.timer)) begin
        csr_op_t op;
        op = csr_queue[chan].pop_front();
        csr.req[chan] <= 1'b1;
        csr.write[chan] <= op.write;
        csr.addr[chan] <= CSR_QW_ADDR_W'((RB_TRACKER + op.offset) >> 3);
        if (op.wide) begin
          csr.strb[chan]  <= 8'hFF;
          csr.wdata[chan] <= op.data;
        end else begin
          csr.strb[chan]  <= op.offset[2] ? 8'hF0 : 8'h0F;
          csr.wdata[chan] <= op.offset[2] ? {op.data[31:0], 32'h0} : {32'h0, op.data[31:0]};
        end
        read_issued[chan] <= !op.write;
        read_hi[chan] <= op.offset[2];
      end
    end
  endtask

  task automatic csr_write(int side, int unsigned offset, bit [31:0] data);
    csr_op_t op;
    op.write  = 1;
    op.offset = offset;
    op.data   = data;
    op.wide   = 0;
    op.timed  = 0;
    csr_queue[chan_of(side)].push_back(op);
    while (csr_queue[chan_of(side)].size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // a write applied in the cycle in which the timer holds the given value
  task automatic csr_write_at(int side, int unsigned offset, bit [31:0] data,
                              longint unsigned at_timer);
    csr_op_t op;
    op.write = 1;
    op.offset = offset;
    op.data = data;
    op.wide = 0;
    op.timed = 1;
    op.at_timer = at_timer;
    csr_queue[chan_of(side)].push_back(op);
    while (csr_queue[chan_of(side)].size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // a write queued without waiting, of one dword or of the whole quadword
  function automatic void csr_post(int side, int unsigned offset, bit [63:0] data, bit wide,
                                   int lane = 0);
    csr_op_t op;
    if (wide && offset[2]) fail("64-bit write to an odd dword");
    op.write  = 1;
    op.offset = offset;
    op.data   = data;
    op.wide   = wide;
    op.timed  = 0;
    csr_queue[chan_of(side, lane)].push_back(op);
  endfunction

  // a read queued without waiting, whose result read_result keeps
  function automatic void csr_post_read(int side, int unsigned offset, int lane = 0);
    csr_op_t op;
    op.write  = 0;
    op.offset = offset;
    op.data   = 0;
    op.wide   = 0;
    op.timed  = 0;
    read_result[chan_of(side, lane)].delete();
    csr_queue[chan_of(side, lane)].push_back(op);
  endfunction

  task automatic csr_read(int side, int unsigned offset, output bit [31:0] data);
    csr_op_t op;
    op.write  = 0;
    op.offset = offset;
    op.data   = 0;
    op.wide   = 0;
    op.timed  = 0;
    read_result[chan_of(side)].delete();
    csr_queue[chan_of(side)].push_back(op);
    while (read_result[chan_of(side)].size() == 0) @(posedge clk);
    data = read_result[chan_of(side)].pop_front();
  endtask

  // ---------------------------------------------------------------------------------------
  // chassis ingress pipeline model
  typedef struct {
    int unsigned decode;
    int unsigned first_half;
    int unsigned lane;
    int unsigned beats;
    int unsigned guest;
    int unsigned epoch;
    bit parity;
    bit tracked;
    bit [KEY_W-1:0] key;
    int unsigned page;
    bit bad;
  } tlp_t;

  tlp_t inflight[$];
  int unsigned queued_descs;
  int unsigned next_decode;
  int unsigned tlps_sent;
  // cycles with both lanes' events for one guest and parity
  int unsigned pairs_inc;
  int unsigned pairs_drop;
  int unsigned pairs_desc;

  function automatic bit [KEY_W-1:0] random_key();
    return {3'($urandom_range(7)), 11'($urandom), 32'($urandom)};
  endfunction

  function automatic int unsigned pick_page(bit [KEY_W-1:0] key);
    int unsigned word;
    if (words_per_region == 0) return $urandom_range(511);
    // each region uses its own few words
    word = (key[7:0] + $urandom_range(words_per_region - 1)) % 8;
    return word * 64 + $urandom_range(63);
  endfunction

  // pages that must be written, one single-beat TLP each, ahead of random traffic
  bit [GUEST_W+KEY_W+PAGE_IDX_W-1:0] forced_pages[$];

  // In the x16 build a TLP starts in either half of a beat and takes `beats` halves. Both
  // halves of a beat take the parity snapshot of that beat's decode cycle. Events of a TLP
  // go out in the lane of its first half (pending increment) or of its last half (the
  // descriptor or the pending drop).
  function automatic int unsigned eop_cycle(tlp_t t);
    return (t.first_half + t.beats - 1) / LANES + PIPE_FP_CYCLE;
  endfunction

  function automatic int unsigned eop_lane(tlp_t t);
    return (t.first_half + t.beats - 1) % LANES;
  endfunction

  task automatic traffic();
    bit [MAX_GUESTS-1:0][1:0] busy;
    for (int lane = 0; lane < LANES; lane++) begin
      desc.valid[lane] <= 1'b0;
      desc.pend_inc[lane] <= 1'b0;
      desc.pend_drop[lane] <= 1'b0;
    end
    if (!rst_n) begin
      inflight.delete();
      queued_descs = 0;
      next_decode  = 0;
      desc.pipe_busy <= '0;
    end else begin
      bit [LANES-1:0] inc;
      bit [LANES-1:0] drop;
      bit [LANES-1:0] put;
      int unsigned inc_guest[LANES];
      int unsigned drop_guest[LANES];
      int unsigned put_guest[LANES];
      bit inc_parity[LANES];
      bit drop_parity[LANES];
      bit put_parity[LANES];

      // posted header credits cover the pipeline and the descriptor queue
      for (int lane = 0; lane < LANES; lane++) if (desc.valid[lane]) queued_descs++;
      if (desc_left) queued_descs--;

      // TLPs decoded in the cycle that ends now, low half first
      for (int lane = 0; lane < LANES; lane++) begin
        int unsigned half;
        half = cycle * LANES + lane;
        if (half >= next_decode && inflight.size() + queued_descs < RX_P_HDR_CREDITS * LANES
            && (forced_pages.size() > 0 || (traffic_on && regions.size() > 0
            && $urandom_range(
                99
            ) < load_pct))) begin
          tlp_t t;
          bit [GUEST_W-1:0] guest;
          bit [PAGE_IDX_W-1:0] page;
          t.decode = cycle;
          t.first_half = half;
          t.lane = lane;
          if (forced_pages.size() > 0) begin
            {guest, t.key, page} = forced_pages.pop_front();
            t.page = page;
            t.beats = 1;
            t.bad = 0;
          end else begin
            t.beats = $urandom_range(max_beats, 1);
            {guest, t.key} = regions[$urandom_range(regions.size()-1)];
            t.page = pick_page(t.key);
            t.bad = ($urandom_range(99) < bad_pct);
          end
          t.guest   = guest;
          t.epoch   = model.guests[guest].epoch;
          t.parity  = epoch_parity[guest];
          t.tracked = track_enable[guest];
          if (epoch_parity[guest] !== model.guests[guest].parity())
            fail($sformatf("epoch parity of guest %0d differs from the model", guest));
          inflight.push_back(t);
          next_decode = half + t.beats;
          tlps_sent++;
        end
      end

      // events in the coming cycle
      busy = '0;
      inc  = '0;
      drop = '0;
      put  = '0;
      foreach (inflight[i]) begin
        int unsigned d;
        d = inflight[i].decode;
        if (cycle + 1 == d + PIPE_PEND_CYCLE && inflight[i].tracked) begin
          inc[inflight[i].lane] = 1'b1;
          inc_guest[inflight[i].lane] = inflight[i].guest;
          inc_parity[inflight[i].lane] = inflight[i].parity;
        end
        if (cycle + 1 > d && cycle + 1 <= d + PIPE_FP_CYCLE) begin
          busy[inflight[i].guest][inflight[i].parity] = 1'b1;
        end
        if (cycle + 1 == eop_cycle(inflight[i]) && inflight[i].tracked) begin
          int unsigned lane;
          lane = eop_lane(inflight[i]);
          if (inflight[i].bad) begin
            drop[lane] = 1'b1;
            drop_guest[lane] = inflight[i].guest;
            drop_parity[lane] = inflight[i].parity;
          end else begin
            put[lane] = 1'b1;
            put_guest[lane] = inflight[i].guest;
            put_parity[lane] = inflight[i].parity;
            desc.guest[lane] <= GUEST_W'(inflight[i].guest);
            desc.key[lane] <= inflight[i].key;
            desc.page[lane] <= PAGE_IDX_W'(inflight[i].page);
            desc.parity[lane] <= inflight[i].parity;
            model.guests[inflight[i].guest].add_page(inflight[i].epoch, inflight[i].key,
                                                     inflight[i].page);
          end
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        desc.valid[lane] <= put[lane];
        desc.pend_inc[lane] <= inc[lane];
        desc.pend_drop[lane] <= drop[lane];
        if (inc[lane]) begin
          desc.pend_inc_guest[lane] <= GUEST_W'(inc_guest[lane]);
          desc.pend_inc_parity[lane] <= inc_parity[lane];
        end
        if (drop[lane]) begin
          desc.pend_drop_guest[lane] <= GUEST_W'(drop_guest[lane]);
          desc.pend_drop_parity[lane] <= drop_parity[lane];
        end
      end
      if (LANES > 1) begin
        if (inc == '1 && inc_guest[0] == inc_guest[LANES-1]
            && inc_parity[0] == inc_parity[LANES-1])
          pairs_inc++;
        if (drop == '1 && drop_guest[0] == drop_guest[LANES-1]
            && drop_parity[0] == drop_parity[LANES-1])
          pairs_drop++;
        if (put == '1 && put_guest[0] == put_guest[LANES-1]
            && put_parity[0] == put_parity[LANES-1])
          pairs_desc++;
      end
      desc.pipe_busy <= busy;
      while (inflight.size() > 0 && cycle + 1 > eop_cycle(inflight[0])) begin
        void'(inflight.pop_front());
      end
    end
  endtask

  function automatic bit old_epoch_in_pipe(int unsigned g, int unsigned ep);
    foreach (inflight[i]) begin
      if (inflight[i].guest == g && inflight[i].epoch == ep
          && inflight[i].decode + PIPE_FP_CYCLE >= cycle)
        return 1;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Interrupt reference of the sticky statuses. Overflow, cut overrun and pool full each
  // raise their interrupt when some status goes from clear to set, and a status that
  // software clears in the cycle of a new set counts as set again. The sets are the
  // overflow declarations of the log writer, the cuts that this model refuses (which set
  // the status one cycle later) and the stand-in's park starts.
  typedef enum int {
    SRC_OVF,
    SRC_OVERRUN,
    SRC_POOL
  } sticky_src_e;

  localparam int unsigned STICKY_SOURCES = 3;

  function automatic int unsigned sticky_irq_bit(int src);
    case (src)
      SRC_OVF: return int'(IRQ_OVERFLOW);
      SRC_OVERRUN: return int'(IRQ_CUT_OVERRUN);
      default: return int'(IRQ_POOL_FULL);
    endcase
  endfunction

  // cycles from the set to the interrupt output
  function automatic int unsigned sticky_latency(int src);
    return (src == SRC_OVF) ? 2 : 1;
  endfunction

  bit [MAX_GUESTS-1:0] sticky_ref[STICKY_SOURCES];
  bit [MAX_GUESTS-1:0] refused_q;
  int unsigned sticky_expected[STICKY_SOURCES][$];
  int unsigned sticky_irqs[STICKY_SOURCES];
  int unsigned sticky_sets[STICKY_SOURCES];
  int unsigned sticky_rises[STICKY_SOURCES];
  // rises of a status that was set and cleared in the same cycle
  int unsigned sticky_rises_at_clear[STICKY_SOURCES];

  function automatic void sticky_reset();
    for (int src = 0; src < STICKY_SOURCES; src++) begin
      sticky_ref[src] = '0;
      sticky_expected[src].delete();
    end
    refused_q = '0;
  endfunction

  // interrupts of this cycle against the rises seen LATENCY cycles ago
  function automatic void sticky_check();
    for (int src = 0; src < STICKY_SOURCES; src++) begin
      sticky_src_e name;
      bit due;
      name = sticky_src_e'(src);
      while (sticky_expected[src].size() > 0
             && sticky_expected[src][0] + sticky_latency(src) < cycle) begin
        fail($sformatf("%s: rise in cycle %0d raised no interrupt", name.name(),
                       sticky_expected[src][0]));
        void'(sticky_expected[src].pop_front());
      end
      due = sticky_expected[src].size() > 0
          && sticky_expected[src][0] + sticky_latency(src) == cycle;
      if (irq[sticky_irq_bit(src)]) sticky_irqs[src]++;
      if (irq[sticky_irq_bit(src)] && !due)
        fail($sformatf("%s: interrupt with no status rise", name.name()));
      if (due && !irq[sticky_irq_bit(src)])
        fail($sformatf("%s: rise in cycle %0d raised no interrupt", name.name(),
                       sticky_expected[src][0]));
      if (due) void'(sticky_expected[src].pop_front());
    end
  endfunction

  function automatic void sticky_step(int src, bit [MAX_GUESTS-1:0] set,
                                      bit [MAX_GUESTS-1:0] clear);
    bit [MAX_GUESTS-1:0] rise;
    rise = set & (~sticky_ref[src] | clear);
    if (set != 0) sticky_sets[src]++;
    if (rise != 0) begin
      sticky_rises[src]++;
      sticky_expected[src].push_back(cycle);
    end
    if ((rise & sticky_ref[src] & clear) != 0) sticky_rises_at_clear[src]++;
    sticky_ref[src] = set | (sticky_ref[src] & ~clear);
  endfunction

  // ---------------------------------------------------------------------------------------
  // register effects on the model, decoded independently, and the epoch checks
  bit [31:0] load_lo_shadow;
  bit [31:0] load_hi_shadow;
  bit cmp_enable_shadow;
  bit [31:0] period_shadow;
  bit [MAX_GUESTS-1:0] enables;
  bit [MAX_GUESTS-1:0] timer_guests;
  // timer register writes reach the timer one cycle after they are applied
  bit load_late;
  longint unsigned load_value_late;
  bit cmp_write_late;
  longint unsigned cmp_value_late;
  bit cmp_enable_late;
  bit [31:0] period_late;
  int unsigned guest_overruns[MAX_GUESTS];
  // cuts refused because the same side's other lane cut the guest in that cycle
  int unsigned second_cuts;

  // RING_BASE, CREC_ADDR and PIDX_ADDR writes, per cycle and per guest
  typedef struct {
    int unsigned guest;
    log_address_e which;
    bit high;
    bit [31:0] data;
    int chan;
  } address_write_t;

  typedef struct {
    int unsigned cycle;
    log_address_e which;
  } address_event_t;

  address_write_t address_writes[$];
  address_event_t address_log[MAX_GUESTS][$];

  function automatic bit address_register(int unsigned offset, output log_address_e which);
    case (offset & ~32'h4)
      R_BASE_LO: which = LOG_RING_BASE;
      R_CREC_LO: which = LOG_CREC_ADDR;
      R_PIDX_LO: which = LOG_PIDX_ADDR;
      default: return 0;
    endcase
    return 1;
  endfunction

  // Register read reference. Settings that software writes are kept here as they read back.
  // In the x16 build a read sees the writes of every lower channel of its cycle, in the order
  // host low, host high, chassis low, chassis high, as a read one cycle later would, with
  // the side rules of the cycle applied to those channels alone and without the cycle's
  // hardware events. With one lane a read returns the state before the cycle's writes.
  // Bits that only hardware moves are checked where the lower channels' writes decide them.
  bit [31:0] settings[int unsigned];
  // reads that a lower channel's write of the same cycle decided, and how many of them
  // came from the other side
  int unsigned reads_forwarded;
  int unsigned reads_forwarded_cross;

  function automatic void reset_settings();
    settings.delete();
    for (int g = 0; g < GUESTS; g++) settings[bank(g, R_SIZE)] = 16;
    settings[R_TIMER_GUESTS] = 'h01;
  endfunction

  // bits of a read-write register that a write stores, 0 for any other register
  function automatic bit [31:0] setting_mask(int unsigned offset);
    bit shared;
    shared = offset < BANK_STRIDE;
    if (offset == R_TIMER_GUESTS) return 32'((1 << GUESTS) - 1);
    if (offset >= R_GUEST_EN) return 0;
    case (offset % BANK_STRIDE)
      R_BASE_LO: return 32'hFFFF_FFF0;
      R_BASE_HI, R_CREC_HI, R_PIDX_HI: return 32'hFFFF_FFFF;
      R_SIZE: return 32'h001F_FFFF;
      R_CONS: return 32'h000F_FFFF;
      R_CREC_LO: return 32'hFFFF_FFE0;
      R_PIDX_LO: return 32'hFFFF_FFFC;
      R_CTRL, R_TCTRL: return shared ? 32'h1 : 32'h0;
      R_LOAD_LO, R_LOAD_HI, R_PERIOD, R_STALL: return shared ? 32'hFFFF_FFFF : 32'h0;
      default: return 0;
    endcase
  endfunction

  // one dword of a channel's access to the tracker's registers
  function automatic bit channel_dword(int chan, int half, output int unsigned offset,
                                       output bit [31:0] data, output bit [3:0] strb);
    int addr;
    if (!csr.req[chan]) return 0;
    addr = (int'(csr.addr[chan]) << 3) - int'(RB_TRACKER) + 4 * half;
    if (addr < 0 || addr >= int'(R_GUEST_EN) + 'h100) return 0;
    if (addr < int'(R_GUEST_EN) && addr / BANK_STRIDE >= GUESTS) return 0;
    offset = addr;
    data = csr.wdata[chan][32*half+:32];
    strb = csr.strb[chan][4*half+:4];
    return 1;
  endfunction

  function automatic bit [31:0] byte_bits(bit [3:0] strb);
    bit [31:0] bits;
    for (int b = 0; b < 4; b++) bits[8*b+:8] = {8{strb[b]}};
    return bits;
  endfunction

  // the expected dword of a read of channel chan at offset
  function automatic void expect_dword(int chan, int unsigned offset,
                                       bit [MAX_GUESTS-1:0] draining_before,
                                       output bit [31:0] value, output bit [31:0] care,
                                       output bit decided, output bit crossed);
    int seen;
    int unsigned g;
    int unsigned reg_offset;
    bit [31:0] mask;
    bit [MAX_GUESTS-1:0] en_order[2];
    bit wrote_en[2];
    bit [MAX_GUESTS-1:0] side_so_far[2];
    bit [MAX_GUESTS-1:0] cuts[CHANNELS];
    bit [MAX_GUESTS-1:0] clears[CHANNELS];
    bit [MAX_GUESTS-1:0] tried_by_side[2];
    bit [MAX_GUESTS-1:0] cut_seen;
    bit [MAX_GUESTS-1:0] refused;
    bit [MAX_GUESTS-1:0] ovf_cleared;
    bit [MAX_GUESTS-1:0] overrun_cleared;
    bit pool_cleared;
    bit [MAX_GUESTS-1:0] taken;
    bit [31:0] stored;
    bit [3:0] written_bytes;
    bit written;

    seen = (LANES > 1) ? chan : 0;
    g = (offset < R_GUEST_EN) ? offset / BANK_STRIDE : 0;
    reg_offset = (offset < R_GUEST_EN) ? offset % BANK_STRIDE : offset;
    mask = setting_mask(offset);
    stored = (offset == R_CMP_LO || offset == R_CMP_HI) ? 32'hFFFF_FFFF : mask;
    decided = 0;
    crossed = 0;

    // the lower channels in order, each side's GUEST_EN sequence on its own
    en_order = '{enables, enables};
    wrote_en = '{0, 0};
    side_so_far = '{'0, '0};
    ovf_cleared = '0;
    overrun_cleared = '0;
    pool_cleared = 0;
    value = settings.exists(offset) ? settings[offset] : 32'h0;
    written_bytes = 0;
    for (int lower = 0; lower < seen; lower++) begin
      int side;
      side = lower / LANES;
      cuts[lower] = '0;
      clears[lower] = '0;
      if (!csr.write[lower]) continue;
      for (int half = 0; half < 2; half++) begin
        int unsigned at;
        bit [31:0] data;
        bit [3:0] strb;
        if (!channel_dword(lower, half, at, data, strb) || strb == 0) continue;
        if (at == offset) begin
          written_bytes |= strb;
          if (lower / LANES != chan / LANES) crossed = 1;
          value = (value & ~byte_bits(strb)) | (data & byte_bits(strb) & stored);
        end
        if (at == R_GUEST_EN && strb[0]) begin
          clears[lower] = en_order[side] & ~data[MAX_GUESTS-1:0];
          en_order[side] = data[MAX_GUESTS-1:0] |
              (clears[lower] & (draining_before | side_so_far[side]));
          wrote_en[side] = 1;
        end
        if (at == R_GUEST_CUT && strb[0]) cuts[lower] |= data[MAX_GUESTS-1:0];
        if (at < R_GUEST_EN && at % BANK_STRIDE == R_CUT && strb[0] && data[0])
          cuts[lower][at/BANK_STRIDE] = 1;
        if (at < R_GUEST_EN && at % BANK_STRIDE == R_OVF && strb[0]) begin
          ovf_cleared[at/BANK_STRIDE] |= data[0];
          overrun_cleared[at/BANK_STRIDE] |= data[1];
          if (at == R_OVF) pool_cleared |= data[4];
        end
      end
      side_so_far[side] |= cuts[lower] | clears[lower];
    end
    written = written_bytes != 0;

    // the host's clears count while the chassis has not written GUEST_EN, and a second cut
    // from one side is refused
    tried_by_side = '{'0, '0};
    cut_seen = '0;
    refused = '0;
    for (int lower = 0; lower < seen; lower++) begin
      int side;
      bit [MAX_GUESTS-1:0] tried;
      side = lower / LANES;
      tried = cuts[lower];
      if (side == SIDE_C || !wrote_en[SIDE_C]) tried |= clears[lower];
      refused |= tried & tried_by_side[side];
      tried_by_side[side] |= tried;
      cut_seen |= tried;
    end
    refused |= cut_seen & draining_before;
    taken = cut_seen & ~draining_before;

    care = 32'h0;
    if (mask != 0 || offset >= R_GUEST_EN + 'h18) begin
      care = 32'hFFFF_FFFF;
      decided = written;
    end else if (offset < R_GUEST_EN && g != 0 && reg_offset inside {R_CTRL, R_TIMER_LO,
               R_TIMER_LO + 4, R_LOAD_LO, R_LOAD_HI, R_CMP_LO, R_CMP_HI, R_TCTRL, R_PERIOD,
               R_STALL, R_POOLFULL}) begin
      value = 0;
      care = 32'hFFFF_FFFF;
    end else begin
      case (reg_offset)
        R_CUT, R_GUEST_CUT: begin
          value = 0;
          care = 32'hFFFF_FFFF;
        end
        R_CMP_LO, R_CMP_HI: begin
          care = byte_bits(written_bytes);
          decided = written;
        end
        R_STATUS: begin
          value = {29'd0, 1'(model.guests[g].epoch + taken[g]), cut_seen[g], 1'b0};
          care = {28'hFFF_FFFF, 1'b0, 1'b1, cut_seen[g], 1'b0};
          decided = cut_seen[g];
        end
        R_EPOCH: begin
          value = model.guests[g].epoch + taken[g];
          care = 32'hFFFF_FFFF;
          decided = cut_seen[g];
        end
        R_OVF: begin
          // pool full is bank 0's alone, and exact: only its set and clears move it
          value = {27'd0, g == 0 && sticky_ref[SRC_POOL][0] && !pool_cleared, 2'b00, refused[g],
                   1'b0};
          care = {28'hFFF_FFFF, 2'b00, refused[g] | overrun_cleared[g], ovf_cleared[g]};
          decided = refused[g] || overrun_cleared[g] || ovf_cleared[g];
        end
        R_RECORDS, R_EPOCHS, R_DISCARD, R_POOLFULL: begin
          value = 0;
          care = written ? 32'hFFFF_FFFF : 32'h0;
          decided = written;
        end
        R_GUEST_EN: begin
          value = 32'(wrote_en[SIDE_C] ? en_order[SIDE_C] : en_order[SIDE_H]);
          care = 32'hFFFF_FFFF;
          decided = wrote_en[SIDE_H] || wrote_en[SIDE_C];
        end
        R_GUEST_OVF: begin
          value = 0;
          care = {24'hFF_FFFF, ovf_cleared};
          decided = ovf_cleared != 0;
        end
        R_GUEST_OVERRUN: begin
          value = 32'(refused);
          care = {24'hFF_FFFF, refused | overrun_cleared};
          decided = (refused | overrun_cleared) != 0;
        end
        R_GUEST_DRAINING: begin
          value = 32'(cut_seen);
          care = {24'hFF_FFFF, cut_seen};
          decided = cut_seen != 0;
        end
        default: ;
      endcase
    end
    if (!decided) crossed = 0;
  endfunction

  // expectations of the reads applied in this cycle
  function automatic void expect_reads(bit [MAX_GUESTS-1:0] draining_before);
    for (int chan = 0; chan < CHANNELS; chan++) begin
      read_expect_t e;
      bit any_decided;
      bit any_crossed;
      if (!csr.req[chan] || csr.write[chan]) continue;
      e.value = '0;
      e.care = '0;
      e.offset = (int'(csr.addr[chan]) << 3) - int'(RB_TRACKER);
      any_decided = 0;
      any_crossed = 0;
      for (int half = 0; half < 2; half++) begin
        int unsigned offset;
        bit [31:0] data;
        bit [3:0] strb;
        bit [31:0] value;
        bit [31:0] care;
        bit decided;
        bit crossed;
        if (!channel_dword(chan, half, offset, data, strb)) continue;
        expect_dword(chan, offset, draining_before, value, care, decided, crossed);
        e.value[32*half+:32] = value;
        e.care[32*half+:32] = care;
        any_decided |= decided;
        any_crossed |= crossed;
      end
      if (any_decided) reads_forwarded++;
      if (any_crossed) reads_forwarded_cross++;
      read_expect[chan].push_back(e);
    end
  endfunction

  // every write of the cycle, in channel order, into the settings
  function automatic void apply_settings();
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (!csr.write[chan]) continue;
      for (int half = 0; half < 2; half++) begin
        int unsigned offset;
        bit [31:0] data;
        bit [3:0] strb;
        bit [31:0] mask;
        if (!channel_dword(chan, half, offset, data, strb)) continue;
        mask = setting_mask(offset);
        if (mask == 0) continue;
        if (!settings.exists(offset)) settings[offset] = 0;
        settings[offset] = (settings[offset] & ~byte_bits(strb)) | (data & byte_bits(strb) & mask);
      end
    end
  endfunction

  function automatic int unsigned total_cuts();
    int unsigned n;
    n = 0;
    foreach (model.guests[g]) n += model.guests[g].cuts;
    return n;
  endfunction

  task automatic model_step();
    if (!rst_n) begin
      model.reset();
      load_lo_shadow = 0;
      load_hi_shadow = 0;
      cmp_enable_shadow = 0;
      period_shadow = 0;
      enables = MAX_GUESTS'(1);
      timer_guests = MAX_GUESTS'(1);
      load_late = 0;
      load_value_late = 0;
      cmp_write_late = 0;
      cmp_value_late = 0;
      cmp_enable_late = 0;
      period_late = 0;
      reset_settings();
      foreach (read_expect[chan]) read_expect[chan].delete();
      sticky_reset();
      cycle <= 0;
    end else begin
      bit [MAX_GUESTS-1:0] cut_write;
      bit [MAX_GUESTS-1:0] cut_twice;
      bit [MAX_GUESTS-1:0] side_enables[2];
      bit en_written[2];
      bit [MAX_GUESTS-1:0] lane_cuts[2][LANES];
      bit [MAX_GUESTS-1:0] lane_clears[2][LANES];
      bit [MAX_GUESTS-1:0] lane_attempts[2][LANES];
      bit timer_fires;
      bit [MAX_GUESTS-1:0] timer_guests_next;
      bit [MAX_GUESTS-1:0] draining_before;
      bit load;
      bit cmp_write;
      bit [MAX_GUESTS-1:0] refused_now;
      bit [MAX_GUESTS-1:0] ovf_clears;
      bit [MAX_GUESTS-1:0] overrun_clears;
      bit pool_clear;
      longint unsigned cmp_value;
      int result[MAX_GUESTS];
      cycle <= cycle + 1;

      for (int g = 0; g < GUESTS; g++) begin
        if (epoch_parity[g] !== model.guests[g].parity())
          fail($sformatf("epoch_parity of guest %0d differs from the model", g));
        if (irq[epoch_source(g)]) model.guests[g].epoch_irq();
        draining_before[g] = model.guests[g].draining;
      end
      if (track_enable !== enables) fail("track_enable differs from the model");
      sticky_check();
      if (host_contained) begin
        for (int g = 0; g < GUESTS; g++) begin
          model.guests[g].mark_lost(model.guests[g].epoch);
          if (model.guests[g].draining) model.guests[g].mark_lost(model.guests[g].epoch - 1);
        end
      end

      expect_reads(draining_before);

      // Register channels in order. The lanes of one side act as if one cycle apart: a
      // GUEST_EN clear after a cut of the same guest by the side's low lane is refused, and
      // a second cut of a guest from one side is refused as an overrun. Between the sides
      // the release 1.1 rules hold: the chassis's GUEST_EN value replaces the host's, and
      // cuts of both sides are one cut.
      load = 0;
      cmp_write = 0;
      cmp_value = cmp_write_late ? cmp_value_late : model.cmp;
      timer_guests_next = timer_guests;
      address_writes.delete();
      ovf_clears = '0;
      overrun_clears = '0;
      pool_clear = 0;
      for (int side = 0; side < 2; side++) begin
        bit [MAX_GUESTS-1:0] so_far;
        side_enables[side] = enables;
        en_written[side] = 0;
        so_far = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          int chan;
          chan = chan_of(side, lane);
          lane_cuts[side][lane] = '0;
          lane_clears[side][lane] = '0;
          for (int half = 0; half < 2; half++) begin
            int unsigned offset;
            int unsigned g;
            bit [31:0] data;
            log_address_e which;
            if (!csr.req[chan] || !csr.write[chan] || !csr.strb[chan][4*half]) continue;
            offset = (int'(csr.addr[chan]) << 3) - RB_TRACKER + 4 * half;
            data = csr.wdata[chan][32*half+:32];
            g = offset / BANK_STRIDE;
            if (offset < R_GUEST_EN && offset % BANK_STRIDE == R_OVF) begin
              ovf_clears[g] |= data[0];
              overrun_clears[g] |= data[1];
              if (g == 0) pool_clear |= data[4];
            end
            if (offset >= R_GUEST_EN) begin
              case (offset)
                R_GUEST_EN: begin
                  bit [MAX_GUESTS-1:0] value;
                  value = data[MAX_GUESTS-1:0];
                  lane_clears[side][lane] = side_enables[side] & ~value;
                  side_enables[side] = value |
                      (lane_clears[side][lane] & (draining_before | so_far));
                  en_written[side] = 1;
                end
                R_GUEST_CUT: lane_cuts[side][lane] |= data[MAX_GUESTS-1:0];
                R_TIMER_GUESTS: timer_guests_next = data[MAX_GUESTS-1:0];
                default: ;
              endcase
            end else if (offset % BANK_STRIDE == R_CUT) begin
              if (data[0]) lane_cuts[side][lane][g] = 1;
            end else if (address_register(offset % BANK_STRIDE, which)) begin
              address_writes.push_back('{guest: g, which: which, high: offset[2], data: data,
                                         chan: chan});
            end else if (g == 0) begin
              case (offset)
                R_LOAD_LO: load_lo_shadow = data;
                R_LOAD_HI: begin
                  load_hi_shadow = data;
                  load = 1;
                end
                R_CMP_LO: begin
                  cmp_value[31:0] = data;
                  cmp_write = 1;
                end
                R_CMP_HI: begin
                  cmp_value[63:32] = data;
                  cmp_write = 1;
                end
                R_TCTRL:   cmp_enable_shadow = data[0];
                R_PERIOD:  period_shadow = data;
                default:   ;
              endcase
            end
          end
          so_far |= lane_cuts[side][lane] | lane_clears[side][lane];
        end
      end

      // the host's clears count only when the chassis leaves GUEST_EN alone
      cut_write = '0;
      cut_twice = '0;
      for (int side = 0; side < 2; side++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          lane_attempts[side][lane] = lane_cuts[side][lane];
          if (side == SIDE_C || !en_written[SIDE_C])
            lane_attempts[side][lane] |= lane_clears[side][lane];
          cut_write |= lane_attempts[side][lane];
        end
        if (LANES > 1) cut_twice |= lane_attempts[side][0] & lane_attempts[side][LANES-1];
      end

      // A cut that only a high lane makes takes the log addresses that its side's low lane
      // wrote in the same cycle, as a read in that lane would see them. A timer cut of the
      // guest takes the addresses before the cycle's writes.
      timer_fires = model.cmp_enable && model.timer == model.cmp;
      for (int g = 0; g < GUESTS; g++) begin
        int first_side;
        int first_lane;
        first_side = -1;
        first_lane = 0;
        for (int side = 0; side < 2 && first_side < 0; side++) begin
          for (int lane = 0; lane < LANES && first_side < 0; lane++) begin
            if (lane_attempts[side][lane][g]) begin
              first_side = side;
              first_lane = lane;
            end
          end
        end
        if (first_side < 0 || first_lane == 0 || (timer_fires && timer_guests[g])) continue;
        foreach (address_writes[i]) begin
          if (address_writes[i].guest == g && address_writes[i].chan == chan_of(first_side)) begin
            model.guests[g].write_address(address_writes[i].which, address_writes[i].high,
                                          address_writes[i].data);
          end
        end
      end

      model.step(cut_write, timer_guests, load_late, load_value_late, cmp_write_late,
                 cmp_value_late, cmp_enable_late, period_late, cycle, result);

      // address writes of this cycle count from the guest's next cut on
      foreach (address_writes[i]) begin
        address_write_t w;
        w = address_writes[i];
        model.guests[w.guest].write_address(w.which, w.high, w.data);
        if (address_log[w.guest].size() == 0 || address_log[w.guest][$].cycle != cycle
            || address_log[w.guest][$].which != w.which)
          address_log[w.guest].push_back('{cycle: cycle, which: w.which});
      end
      apply_settings();
      enables = en_written[SIDE_C] ? side_enables[SIDE_C] : side_enables[SIDE_H];
      timer_guests = timer_guests_next;
      load_late = load;
      load_value_late = {load_hi_shadow, load_lo_shadow};
      cmp_write_late = cmp_write;
      cmp_value_late = cmp_value;
      cmp_enable_late = cmp_enable_shadow;
      period_late = period_shadow;
      refused_now = '0;
      foreach (result[g]) begin
        if (result[g] == 2 || (result[g] == 1 && cut_twice[g])) begin
          refused_now[g] = 1;
          guest_overruns[g]++;
        end
        if (result[g] == 1 && cut_twice[g]) begin
          model.guests[g].overruns++;
          second_cuts++;
        end
      end

      // a refused cut sets its guest's status in the next cycle
      sticky_step(SRC_OVERRUN, refused_q, overrun_clears);
      refused_q = refused_now;
      sticky_step(SRC_OVF, dut.ovf_set, ovf_clears);
      sticky_step(SRC_POOL, MAX_GUESTS'(dut.trk.park_start), MAX_GUESTS'(pool_clear));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // LP receiver, host memory and record checks
  typedef enum {
    WAIT_RECORDS,
    WAIT_CREC,
    WAIT_IRQ
  } close_state_e;

  close_state_e close_state[MAX_GUESTS];
  int unsigned ring_wp[MAX_GUESTS];
  int unsigned ring_epoch_start[MAX_GUESTS];
  bit [31:0] pidx_seen[MAX_GUESTS];
  int unsigned crecs_seen[MAX_GUESTS];
  int unsigned records_seen[MAX_GUESTS];
  int unsigned last_drain_cycles;
  int unsigned max_drain_cycles;
  int unsigned last_crec_cycle;

  // log writes of each guest's closing epoch, for placing the address writes
  typedef struct {
    int unsigned first;
    int unsigned last;
  } span_t;

  span_t record_spans[MAX_GUESTS][$];
  int unsigned pidx_cycle[MAX_GUESTS];

  // address writes at points of a drain: after the first record write of the epoch with
  // more to come, after its last record write, and after its producer index
  bit [MAX_GUESTS-1:0] arm_between;
  bit [MAX_GUESTS-1:0] arm_close;
  bit [MAX_GUESTS-1:0] arm_crec;
  int unsigned address_sets[MAX_GUESTS];
  int unsigned lp_hold_until;
  bit [MAX_GUESTS-1:0] hold_after_pidx;
  int held_guest;

  typedef enum {
    POINT_IDLE,
    POINT_CUT,
    POINT_BEFORE_RECORDS,
    POINT_IN_RECORD,
    POINT_BETWEEN_RECORDS,
    POINT_BEFORE_PIDX,
    POINT_BEFORE_CREC,
    POINT_WITH_CLOSE
  } drain_point_e;

  bit [2:0] points_hit[MAX_GUESTS][POINT_WITH_CLOSE+1];

  bit in_tlp;
  bit [HDR_W-1:0] tlp_header;
  int unsigned tlp_payload_dw;
  int unsigned tlp_beat;
  int unsigned tlp_sop_cycle;
  byte unsigned tlp_bytes[$];

  task automatic lp_receive();
    if (!rst_n) begin
      lp.ready <= 1'b0;
      in_tlp = 0;
    end else begin
      bit ready;
      ready = ($urandom_range(99) < lp_ready_pct);
      if (lp.valid[0] && lp.ready) receive_beat();
      lp.ready <= ready && cycle >= lp_hold_until;
      for (int g = 0; g < GUESTS; g++) begin
        if (irq[epoch_source(g)]) begin
          if (close_state[g] != WAIT_IRQ)
            fail($sformatf("epoch interrupt of guest %0d before its completion record", g));
          close_state[g] = WAIT_RECORDS;
          ring_epoch_start[g] = ring_wp[g];
          record_spans[g].delete();
        end
      end
    end
  endtask

  task automatic receive_beat();
    if (lp.sop[0]) begin
      if (in_tlp) fail("sop inside a TLP");
      in_tlp = 1;
      tlp_header = lp.data[0][HDR_W-1:0];
      tlp_payload_dw = lp.payload_dw[0];
      tlp_beat = 0;
      tlp_sop_cycle = cycle;
      tlp_bytes.delete();
      for (int k = 0; k < FIRST_BEAT_BYTES; k++) tlp_bytes.push_back(lp.data[0][128+8*k+:8]);
    end else begin
      if (!in_tlp) fail("beat outside a TLP");
      tlp_beat++;
      for (int k = 0; k < BEAT_BYTES; k++) tlp_bytes.push_back(lp.data[0][8*k+:8]);
    end
    if (lp.bad[0] || lp.tracked[0]) fail("LP beat marked bad or tracked");
    if (lp.eop[0]) begin
      int unsigned beats;
      int unsigned last_dw;
      beats = tlp_beats(11'(tlp_payload_dw));
      if (tlp_beat + 1 != beats)
        fail($sformatf("TLP of %0d dwords took %0d beats", tlp_payload_dw, tlp_beat + 1));
      last_dw = (tlp_beat == 0) ? HDR_SLOT_DW + tlp_payload_dw
          : tlp_payload_dw - 12 - 16 * (tlp_beat - 1);
      if (lp.dw_count[0] != last_dw)
        fail($sformatf("dw_count %0d, expected %0d", lp.dw_count[0], last_dw));
      in_tlp = 0;
      tlp_done();
    end
  endtask

  // the guest whose ring, as its closing epoch took it at the cut, holds the address
  function automatic int ring_guest(longint unsigned addr);
    for (int g = 0; g < GUESTS; g++) begin
      longint unsigned base;
      base = model.guests[g].log_ring_base();
      if (addr >= base && addr < base + ring_size[g] * SLOT_BYTES) return g;
    end
    return -1;
  endfunction

  task automatic tlp_done();
    bit [31:0] dw0;
    bit [31:0] dw1;
    bit is_4dw;
    longint unsigned addr;
    int unsigned length;
    int unsigned bytes;
    int g;
    byte unsigned payload[$];
    dw0 = tlp_header[31:0];
    dw1 = tlp_header[63:32];
    is_4dw = (dw0[31:24] == FT_MWR64);
    if (dw0[31:24] != FT_MWR32 && dw0[31:24] != FT_MWR64) fail("LP TLP is not a memory write");
    if (dw0[23:10] != 0) fail("TC, attributes or flags not zero");
    length = (dw0[9:0] == 0) ? 1024 : dw0[9:0];
    if (length != tlp_payload_dw) fail("Length differs from payload_dw");
    if (dw1[31:16] != cfg_h.bdf) fail("requester ID is not the host's ID");
    if (dw1[15:8] != 0) fail("tag not zero");
    if (dw1[3:0] != 4'hF) fail("first byte enables not 0xF");
    if (dw1[7:4] != ((length == 1) ? 4'h0 : 4'hF)) fail("last byte enables wrong");
    addr = is_4dw ? {tlp_header[95:64], tlp_header[127:98], 2'b00}
        : {32'd0, tlp_header[95:66], 2'b00};
    if (is_4dw && addr[63:32] == 0) fail("4-DW header below 4 GiB");
    if (!is_4dw && tlp_header[127:96] != 0) fail("3-DW header with nonzero dword 3");
    bytes = length * 4;
    for (int i = 0; i < bytes; i++) payload.push_back(tlp_bytes[i]);
    mem.write(addr, payload);

    for (g = 0; g < GUESTS; g++) begin
      if (addr == model.guests[g].log_pidx_addr() || addr == model.guests[g].log_crec_addr())
        break;
    end
    if (g < GUESTS && addr == model.guests[g].log_pidx_addr()) begin
      if (close_state[g] != WAIT_RECORDS || length != 1)
        fail($sformatf("producer index of guest %0d out of order", g));
      pidx_seen[g]   = mem.dword(addr);
      close_state[g] = WAIT_CREC;
      pidx_cycle[g]  = cycle;
      if (hold_after_pidx[g]) begin
        hold_after_pidx = '0;
        held_guest = g;
        lp_hold_until = '1;
      end
      if (arm_crec[g]) begin
        arm_crec[g] = 0;
        post_addresses(g, SIDE_C, 0);
      end
    end else if (g < GUESTS) begin
      if (close_state[g] != WAIT_CREC || length != 8)
        fail($sformatf("completion record of guest %0d out of order", g));
      close_state[g] = WAIT_IRQ;
      check_epoch(g);
    end else begin
      int unsigned slots;
      longint unsigned offset;
      g = ring_guest(addr);
      if (g < 0) begin
        fail($sformatf("LP write to %h, no guest's ring", addr));
        return;
      end
      slots  = bytes / 16;
      offset = addr - model.guests[g].log_ring_base();
      if (close_state[g] != WAIT_RECORDS) fail("record write after the producer index");
      if (model.guests[g].next_to_close >= model.guests[g].epoch)
        fail($sformatf("record write of guest %0d with no epoch closing", g));
      if (old_epoch_in_pipe(g, model.guests[g].next_to_close))
        fail("record ahead of its epoch's data");
      if (bytes > size_code_bytes(cfg_h.max_payload)) fail("record write above max payload");
      if ((addr & 'hFFF) + bytes > 4096) fail("record write crosses 4 KiB");
      if (offset % 16 != 0) fail("record write outside the ring");
      if (offset / 16 != ring_wp[g])
        fail($sformatf("record write at slot %0d, expected %0d", offset / 16, ring_wp[g]));
      if (ring_wp[g] + slots > ring_size[g]) fail("record write past the ring end");
      ring_wp[g] = (ring_wp[g] + slots) % ring_size[g];
      record_spans[g].push_back('{first: tlp_sop_cycle, last: cycle});
      if (arm_between[g] || arm_close[g]) write_after_record(g);
    end
  endtask

  // The n-th address set of a guest. Each step changes both halves of all three addresses,
  // and no two sets of any guests overlap up to n = 15. Guest 7 starts at the ring base
  // 0x80_0000_0000 and moves to 0x81_0010_0000.
  function automatic void next_addresses(int unsigned g, output bit [63:0] base,
                                         output bit [63:0] crec, output bit [63:0] pidx);
    bit [63:0] n;
    n = address_sets[g]++;
    if (n > 15) fail($sformatf("guest %0d ran out of address sets", g));
    base = 64'h80_0000_0000 + n * 64'h1_0010_0000 + (7 - g) * 64'h100_0000;
    crec = 64'h40_0000_0000 + n * 64'h1_0000_1000 + g * 64'h100;
    pidx = 64'h50_0000_0000 + n * 64'h1_0000_0800 + g * 64'h40;
  endfunction

  // A new address set of a guest: RING_BASE and PIDX_ADDR on one side, PIDX_ADDR first if
  // asked, and CREC_ADDR on the other. LP is held until all three are applied, so the next
  // log write of the drain comes after them.
  function automatic void post_addresses(int unsigned g, int side, bit pidx_first);
    bit [63:0] base;
    bit [63:0] crec;
    bit [63:0] pidx;
    int unsigned queued;
    next_addresses(g, base, crec, pidx);
    if (pidx_first) csr_post(side, bank(g, R_PIDX_LO), pidx, 1);
    csr_post(side, bank(g, R_BASE_LO), base, 1);
    if (!pidx_first) csr_post(side, bank(g, R_PIDX_LO), pidx, 1);
    csr_post(1 - side, bank(g, R_CREC_LO), crec, 1);
    queued = csr_queue[chan_of(SIDE_H)].size();
    if (csr_queue[chan_of(SIDE_C)].size() > queued) queued = csr_queue[chan_of(SIDE_C)].size();
    if (cycle + queued + 1 > lp_hold_until) lp_hold_until = cycle + queued + 1;
  endfunction

  function automatic void write_after_record(int unsigned g);
    int unsigned written;
    int unsigned all;
    guest_model gm;
    gm = model.guests[g];
    written = (ring_wp[g] + ring_size[g] - ring_epoch_start[g]) % ring_size[g];
    all = epoch_slots(gm.open_epochs[gm.next_to_close]);
    if (arm_between[g] && written < all) begin
      arm_between[g] = 0;
      post_addresses(g, SIDE_H, 0);
    end else if (arm_close[g] && written == all) begin
      arm_close[g] = 0;
      post_addresses(g, SIDE_H, 1);
    end
  endfunction

  // where an address write of cycle w fell in the drain that ends now
  function automatic drain_point_e drain_point(int unsigned g, int unsigned w,
                                               int unsigned cut_cycle);
    if (w < cut_cycle) return POINT_IDLE;
    if (w == cut_cycle) return POINT_CUT;
    foreach (record_spans[g, i]) begin
      if (w >= record_spans[g][i].first && w <= record_spans[g][i].last) return POINT_IN_RECORD;
    end
    if (record_spans[g].size() > 0 && w < record_spans[g][0].first) return POINT_BEFORE_RECORDS;
    if (record_spans[g].size() > 0 && w < record_spans[g][$].first) return POINT_BETWEEN_RECORDS;
    if (w < pidx_cycle[g]) return POINT_BEFORE_PIDX;
    if (w > pidx_cycle[g] && w < cycle) return POINT_BEFORE_CREC;
    return POINT_WITH_CLOSE;
  endfunction

  // At a completion record: the address writes of the drain so far, each with its point
  function automatic void sort_address_writes(int unsigned g, int unsigned ep,
                                              int unsigned cut_cycle);
    while (address_log[g].size() > 0 && address_log[g][0].cycle < cycle) begin
      address_event_t w;
      drain_point_e point;
      w = address_log[g].pop_front();
      point = drain_point(g, w.cycle, cut_cycle);
      points_hit[g][point] |= 3'(1 << w.which);
      if (point != POINT_IDLE)
        $display("%0d: guest %0d epoch %0d: %s written in cycle %0d, %s", cycle, g, ep,
                 w.which.name(), w.cycle, point.name());
    end
  endfunction

  // slots of an epoch's records by the compaction rule
  function automatic int unsigned epoch_slots(epoch_rec e);
    bit [511:0] region_bits[bit [KEY_W-1:0]];
    int unsigned slots;
    slots = 0;
    foreach (e.pages[p]) region_bits[p[KEY_W+PAGE_IDX_W-1:PAGE_IDX_W]][p[8:0]] = 1;
    foreach (region_bits[k]) begin
      int unsigned nonzero;
      nonzero = 0;
      for (int w = 0; w < 8; w++) nonzero += (region_bits[k][64*w+:64] != 0);
      slots += (nonzero < 5) ? nonzero : 5;
    end
    return slots;
  endfunction

  // expand the epoch's records and compare its pages with the model
  task automatic check_epoch(int unsigned g);
    int unsigned ep;
    bit [31:0] flags;
    longint unsigned cut_time;
    int unsigned prod;
    bit got[page_id_t];
    epoch_rec expected;
    int unsigned index;
    int unsigned slots_used;
    int unsigned slots_needed;
    int unsigned missing;
    int unsigned extra;
    longint unsigned crec;
    longint unsigned base;
    guest_model gm;

    gm = model.guests[g];
    crec = gm.log_crec_addr();
    base = gm.log_ring_base();
    ep = mem.dword(crec);
    flags = mem.dword(crec + 4);
    cut_time = {mem.dword(crec + 12), mem.dword(crec + 8)};
    prod = mem.dword(crec + 16);
    crecs_seen[g]++;
    if (ep != gm.next_to_close)
      fail($sformatf(
           "completion record of guest %0d for epoch %0d, expected %0d", g, ep, gm.next_to_close));
    if (!gm.open_epochs.exists(ep)) begin
      fail("completion record for an unknown epoch");
      return;
    end
    expected = gm.open_epochs[ep];
    last_drain_cycles = tlp_sop_cycle - expected.cut_cycle;
    last_crec_cycle = tlp_sop_cycle;
    if (last_drain_cycles > max_drain_cycles) max_drain_cycles = last_drain_cycles;
    if (cut_time != expected.cut_time)
      fail($sformatf("cut time %0d, expected %0d", cut_time, expected.cut_time));
    if (prod != pidx_seen[g]) fail("producer index differs between its write and the record");
    if (prod != ring_wp[g])
      fail($sformatf("producer index %0d, ring written to %0d", prod, ring_wp[g]));
    if (mem.dword(crec + 20) != 0 || mem.dword(crec + 24) != 0 || mem.dword(crec + 28) != 0)
      fail("completion record dwords 5 to 7 not zero");
    if (flags[10:8] != g)
      fail($sformatf("completion record of guest %0d names guest %0d", g, flags[10:8]));
    if (flags[31:11] != 0 || flags[7:1] != 0) fail("completion record flags have unknown bits");

    index = ring_epoch_start[g];
    slots_used = 0;
    while (index != prod) begin
      bit [127:0] s;
      s = mem.slot(base + index * SLOT_BYTES);
      if (s[15:8] != ep[7:0]) fail("record carries the wrong epoch bits");
      if (s[63:59] != 0) fail("record bits [63:59] not zero");
      if (s[1:0] == 2'd1) begin
        bit [KEY_W-1:0] key;
        key = {s[7:5], s[58:16]};
        if (s[127:64] == 0) fail("short record with an empty word");
        for (int b = 0; b < 64; b++) if (s[64+b]) got[page_id(key, 64*s[4:2]+b)] = 1;
        index = (index + 1) % ring_size[g];
        slots_used++;
        records_seen[g]++;
      end else if (s[1:0] == 2'd2) begin
        bit [KEY_W-1:0] key;
        bit [511:0] bits;
        int unsigned nonzero;
        key = {s[7:5], s[58:16]};
        if (s[4:2] != 0 || s[127:64] != 0) fail("full record header has stray bits");
        for (int i = 1; i <= 4; i++) begin
          bits[128*(i-1)+:128] = mem.slot(base + ((index + i) % ring_size[g]) * SLOT_BYTES);
        end
        nonzero = 0;
        for (int w = 0; w < 8; w++) nonzero += (bits[64*w+:64] != 0);
        if (nonzero < 5) fail("full record with fewer than five words");
        for (int p = 0; p < 512; p++) if (bits[p]) got[page_id(key, p)] = 1;
        index = (index + 5) % ring_size[g];
        slots_used += 5;
        records_seen[g]++;
      end else begin
        fail($sformatf("record of unknown type at slot %0d", index));
        break;
      end
    end

    missing = 0;
    extra   = 0;
    foreach (got[p]) if (!expected.pages.exists(p)) extra++;
    foreach (expected.pages[p]) if (!got.exists(p)) missing++;
    if (extra != 0)
      fail($sformatf("guest %0d epoch %0d reports %0d unwritten pages", g, ep, extra));
    if (flags[0]) begin
      if (!expected.lost && !ring_pressure)
        fail($sformatf("guest %0d epoch %0d overflow unexplained", g, ep));
    end else begin
      if (missing != 0) fail($sformatf("guest %0d epoch %0d misses %0d pages", g, ep, missing));
      if (expected.lost)
        fail($sformatf("guest %0d epoch %0d lost writes but reports no overflow", g, ep));
    end

    if (exact && !flags[0]) begin
      slots_needed = epoch_slots(expected);
      if (slots_needed != slots_used)
        fail($sformatf(
             "guest %0d epoch %0d used %0d slots, expected %0d", g, ep, slots_used, slots_needed));
    end
    $display(
        "%0d: guest %0d epoch %0d closed: %0d pages, %0d slots, overflow %0d, cut to record %0d cycles",
        cycle, g, ep, got.size(), slots_used, flags[0], last_drain_cycles);
    sort_address_writes(g, ep, expected.cut_cycle);
    gm.next_to_close++;
    if (consume)
      csr_queue[chan_of(SIDE_C)].push_back('{write: 1, offset: bank(g, R_CONS), data: prod,
                                            wide: 0, timed: 0, at_timer: 0});
  endtask

  // ---------------------------------------------------------------------------------------
  // interrupts other than the epochs'
  int unsigned overflow_irqs;
  int unsigned pool_irqs;

  // A TRK_OVF clear driven in the cycle in which hardware sets the chosen statuses of guest 0
  // (bit 0 overflow, bit 1 cut overrun, bit 4 pool full), on the chassis's low lane. It is
  // driven at the falling edge because the set is only known within its own cycle, so the
  // test keeps that channel idle meanwhile.
  bit [4:0] clear_at_set;
  int unsigned clears_at_set;

  always @(negedge clk) begin
    int chan;
    bit [31:0] bits;
    chan = chan_of(SIDE_C);
    bits = '0;
    if (clear_at_set[0] && dut.ovf_set[0]) bits[0] = 1;
    if (clear_at_set[1] && dut.overrun_any[0]) bits[1] = 1;
    if (clear_at_set[4] && dut.trk.park_start) bits[4] = 1;
    if (rst_n && bits != 0) begin
      if (csr.req[chan]) begin
        fail("the chassis's low lane was busy at a clear in the cycle of a set");
      end else begin
        csr.req[chan] = 1'b1;
        csr.write[chan] = 1'b1;
        csr.addr[chan] = CSR_QW_ADDR_W'((RB_TRACKER + R_OVF) >> 3);
        csr.strb[chan] = 8'hF0;
        csr.wdata[chan] = {bits, 32'h0};
        clears_at_set++;
      end
    end
  end

  // one ordered pass per edge, so every part sees the same pre-edge state
  always @(posedge clk) begin
    lp_receive();
    if (rst_n && dut.u_core.trk.discard) begin
      guest_model gm;
      gm = model.guests[dut.u_core.trk.discard_guest];
      gm.mark_lost(gm.epoch_of_parity(dut.u_core.trk.discard_parity));
    end
    traffic();
    model_step();
    csr_drive();
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (irq[IRQ_OVERFLOW]) overflow_irqs++;
      if (irq[IRQ_POOL_FULL]) pool_irqs++;
      if (irq[IRQ_ERROR] || irq[IRQ_CONTAIN]) fail("tracker raised a foreign interrupt");
      if ($isunknown(
              irq
          ) || $isunknown(
              epoch_parity
          ) || $isunknown(
              track_enable
          ) || $isunknown(
              lp.valid[0]
          ))
        fail("unknown control output");
    end
  end

  always @(posedge clk) begin
    if (cycle > watchdog_cycles) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  // ---------------------------------------------------------------------------------------
  // test steps
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic quiesce();
    traffic_on = 0;
    while (inflight.size() != 0) @(posedge clk);
    while (dut.u_core.queue.size() != 0 || dut.u_core.sets.size() != 0) @(posedge clk);
    wait_cycles(4);
  endtask

  function automatic bit all_closed();
    foreach (model.guests[g]) begin
      if (model.guests[g].next_to_close < model.guests[g].epoch || model.guests[g].draining)
        return 0;
    end
    return 1;
  endfunction

  task automatic wait_closed();
    while (!all_closed()) @(posedge clk);
    wait_cycles(4);
  endtask

  // a cut of guest 0 through its bank, from either side
  task automatic cut_now();
    csr_write($urandom_range(1), R_CUT, 1);
  endtask

  // a cut of a set of guests, through GUEST_CUT or, for one guest, its bank
  task automatic cut_guests(bit [MAX_GUESTS-1:0] set);
    if ($onehot(set) && $urandom_range(1)) begin
      for (int g = 0; g < GUESTS; g++) if (set[g]) csr_write($urandom_range(1), bank(g, R_CUT), 1);
    end else begin
      csr_write($urandom_range(1), R_GUEST_CUT, 32'(set));
    end
  endtask

  task automatic program_ring(int unsigned g, int unsigned size);
    ring_size[g] = size;
    csr_write(SIDE_H, bank(g, R_BASE_LO), ring_base[g][31:0]);
    csr_write(SIDE_H, bank(g, R_BASE_HI), ring_base[g][63:32]);
    csr_write(SIDE_H, bank(g, R_SIZE), size);
  endtask

  // Every guest gets its own ring and record addresses. Guest numbers sit in address bits
  // that keep the rings and records of two guests apart.
  task automatic setup(int unsigned size);
    bit [31:0] status;
    for (int g = 0; g < GUESTS; g++) begin
      ring_base[g] = $urandom_range(1) ? {32'h0, 4'(g), 12'($urandom), 16'h0} :
          {20'h0, 4'(g), 8'($urandom_range(255, 1)), 32'($urandom) & 32'hFFFF_FF00};
      ring_base[g] += 16 * $urandom_range(255);
      crec_addr[g] = $urandom_range(1) ?
          {32'h0000_0010, 3'(g), 24'($urandom), 5'h0} : {32'h0, 4'h8, 3'(g), 20'($urandom), 5'h0};
      pidx_addr[g] = $urandom_range(1) ?
          {32'h0000_0020, 3'(g), 27'($urandom), 2'h0} : {32'h0, 4'h9, 3'(g), 23'($urandom), 2'h0};
      program_ring(g, size);
      csr_write(SIDE_C, bank(g, R_CREC_LO), crec_addr[g][31:0]);
      csr_write(SIDE_C, bank(g, R_CREC_HI), crec_addr[g][63:32]);
      csr_write(SIDE_H, bank(g, R_PIDX_LO), pidx_addr[g][31:0]);
      csr_write(SIDE_H, bank(g, R_PIDX_HI), pidx_addr[g][63:32]);
      csr_write(SIDE_H, bank(g, R_CONS), 0);
    end
    csr_write(SIDE_H, R_CTRL, 1);
    do begin
      csr_read(SIDE_H, R_STATUS, status);
    end while (!status[0]);
  endtask

  // guests in use get their own enable
  task automatic use_guests(int unsigned guests[$]);
    bit [MAX_GUESTS-1:0] set;
    test_guests = guests;
    set = '0;
    foreach (guests[i]) set[guests[i]] = 1;
    csr_write(SIDE_H, R_GUEST_EN, 32'(set));
  endtask

  task automatic make_regions(int unsigned n);
    regions.delete();
    for (int i = 0; i < n; i++) begin
      regions.push_back({GUEST_W'(test_guests[i%test_guests.size()]), random_key()});
    end
  endtask

  // every region of the set gets the given words written, page by page
  task automatic write_regions(int unsigned words);
    int unsigned pages[$];
    foreach (regions[r]) begin
      for (int w = 0; w < words; w++)
      pages.push_back(r * 512 + ((r + w) % 8) * 64 + $urandom_range(63));
    end
    pages.shuffle();
    foreach (pages[i]) forced_pages.push_back({regions[pages[i]/512], 9'(pages[i] % 512)});
    while (forced_pages.size() != 0) @(posedge clk);
  endtask

  task automatic check_counters();
    bit [31:0] value;
    for (int g = 0; g < GUESTS; g++) begin
      csr_read(SIDE_H, bank(g, R_EPOCHS), value);
      if (value != crecs_seen[g])
        fail($sformatf("guest %0d EPOCHS_CNT %0d, expected %0d", g, value, crecs_seen[g]));
      csr_read(SIDE_C, bank(g, R_RECORDS), value);
      if (value != records_seen[g])
        fail($sformatf("guest %0d RECORDS_CNT %0d, expected %0d", g, value, records_seen[g]));
      csr_read(SIDE_H, bank(g, R_PROD), value);
      if (value != ring_wp[g])
        fail($sformatf("guest %0d RING_PROD %0d, expected %0d", g, value, ring_wp[g]));
      csr_read(SIDE_H, bank(g, R_EPOCH), value);
      if (value != model.guests[g].epoch)
        fail($sformatf("guest %0d EPOCH %0d, expected %0d", g, value, model.guests[g].epoch));
    end
    csr_read(SIDE_C, R_GUEST_EN, value);
    if (value != 32'(enables)) fail($sformatf("GUEST_EN %h, expected %h", value, enables));
    csr_read(SIDE_H, R_TIMER_GUESTS, value);
    if (value != 32'(timer_guests)) fail("TIMER_GUESTS differs from the model");
  endtask

  // Every bank right after reset, before setup writes anything. The values are those of the
  // register reference, so a register that only setup would mend is caught here.
  task automatic check_reset_values();
    int unsigned expected[int unsigned];
    int unsigned shared[$] = '{R_CTRL, R_LOAD_LO, R_LOAD_HI, R_CMP_LO, R_CMP_HI, R_TCTRL,
                               R_PERIOD, R_STALL, R_POOLFULL};
    int unsigned own[$] = '{R_BASE_LO, R_BASE_HI, R_CONS, R_PROD, R_CREC_LO, R_CREC_HI,
                            R_PIDX_LO, R_PIDX_HI, R_EPOCH, R_OVF, R_RECORDS, R_EPOCHS,
                            R_DISCARD};
    bit [31:0] value;

    // own and shared registers reset to 0 in every bank
    for (int g = 0; g < GUESTS; g++) begin
      foreach (own[i]) expected[bank(g, own[i])] = 0;
      foreach (shared[i]) expected[bank(g, shared[i])] = 0;
      expected[bank(g, R_SIZE)] = 16;
    end
    expected[R_GUEST_EN] = 'h01;
    expected[R_TIMER_GUESTS] = 'h01;
    expected[R_GUEST_OVF] = 0;
    expected[R_GUEST_OVERRUN] = 0;
    expected[R_GUEST_DRAINING] = 0;

    foreach (expected[offset]) begin
      csr_read(offset[11] ? SIDE_C : SIDE_H, offset, value);
      if (value != expected[offset])
        fail($sformatf("offset %03h reads %h after reset, expected %h", offset, value,
                       expected[offset]));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // tests of guest 0 alone, as in release 1.0
  task automatic test_basic();
    make_regions(40);
    traffic_on = 1;
    repeat (6) begin
      wait_cycles($urandom_range(1500, 300));
      cut_now();
      wait_closed();
    end
  endtask

  task automatic test_exact();
    exact = 1;
    make_regions(60);
    repeat (4) begin
      words_per_region = $urandom_range(8, 1);
      traffic_on = 1;
      wait_cycles($urandom_range(2000, 200));
      quiesce();
      cut_now();
      wait_closed();
    end
  endtask

  // Epochs of one to eight short records, so that the last record write of an epoch is one
  // beat of every fill, and the producer index it leaves is checked each time.
  task automatic test_short_epochs();
    bit [31:0] value;
    exact = 1;
    for (int unsigned count = 1; count <= 8; count++) begin
      make_regions(count);
      write_regions(1);
      quiesce();
      cut_now();
      wait_closed();
      csr_read(SIDE_H, R_PROD, value);
      if (value != ring_wp[0])
        fail($sformatf(
             "RING_PROD %0d after an epoch of %0d records, expected %0d", value, count, ring_wp[0]
             ));
    end
  endtask

  // 256 dirty bins cut at once, among the guests in use
  task automatic test_drain_time(int unsigned words, string target);
    bit [MAX_GUESTS-1:0] set;
    exact = 1;
    lp_ready_pct = 50;
    set = '0;
    foreach (test_guests[i]) set[test_guests[i]] = 1;
    make_regions(256);
    repeat (2) begin
      int unsigned cut_cycle;
      if (words == 0) begin
        traffic_on = 0;
        foreach (regions[r]) begin
          words_per_region = (r % 3 == 0) ? 6 : $urandom_range(4, 1);
        end
        write_regions(3);
        write_regions(2);
      end else begin
        write_regions(words);
      end
      quiesce();
      cut_cycle = cycle;
      if (set == 1) cut_now();
      else csr_write($urandom_range(1), R_GUEST_CUT, 32'(set));
      wait_closed();
      $display("TARGET %s %0d 1500 %s", target, last_crec_cycle - cut_cycle,
               (last_crec_cycle - cut_cycle <= 1500) ? "PASS" : "MISS");
    end
  endtask

  task automatic test_ring_overflow();
    bit [31:0] value;
    ring_pressure = 1;
    consume = 0;
    program_ring(0, 64);
    make_regions(50);
    words_per_region = 8;
    traffic_on = 1;
    wait_cycles(800);
    cut_now();
    wait_closed();
    csr_read(SIDE_H, R_OVF, value);
    if (!value[0]) fail("ring overflow did not set the sticky overflow");
    if (value[3:2] != 0) fail("per-parity overflow not cleared by the completion record");
    if (overflow_irqs == 0) fail("no overflow interrupt");

    // software catches up; the next epochs are whole again
    csr_write(SIDE_H, R_OVF, 1);
    csr_write(SIDE_H, R_CONS, ring_wp[0]);
    ring_pressure = 0;
    consume = 1;
    words_per_region = 1;
    make_regions(8);
    wait_cycles(300);
    cut_now();
    wait_closed();
    csr_read(SIDE_H, R_OVF, value);
    if (value[0]) fail("sticky overflow did not clear");
  endtask

  task automatic test_overrun();
    bit [31:0] value;
    make_regions(30);
    traffic_on = 1;
    wait_cycles(600);
    cut_now();
    cut_now();
    wait_cycles(3);
    cut_now();
    wait_closed();
    csr_read(SIDE_H, R_OVF, value);
    if (!value[1]) fail("cut overrun not sticky");
    csr_write(SIDE_C, R_OVF, 2);
    csr_read(SIDE_H, R_OVF, value);
    if (value[1]) fail("cut overrun did not clear");
    wait_cycles(300);
    cut_now();
    wait_closed();
    if (sticky_rises[SRC_OVERRUN] == 0) fail("no refused cut");
    if (sticky_irqs[SRC_OVERRUN] != sticky_rises[SRC_OVERRUN])
      fail($sformatf("%0d overrun interrupts, expected %0d", sticky_irqs[SRC_OVERRUN],
                     sticky_rises[SRC_OVERRUN]));
  endtask

  // The cut-overrun interrupt is raised once while refused cuts repeat, again after a
  // clear, and again for a clear in the very cycle of a set.
  task automatic test_irq_overrun();
    bit [31:0] value;
    int unsigned refusals;
    int unsigned irqs;
    int unsigned at_clear;
    make_regions(100);
    words_per_region = 8;
    traffic_on = 1;
    wait_cycles(1200);
    cut_now();

    // a refused cut in each of twelve cycles
    refusals = guest_overruns[0];
    irqs = sticky_irqs[SRC_OVERRUN];
    repeat (12) csr_post(SIDE_H, R_CUT, 1, 0);
    wait_posted();
    wait_cycles(4);
    if (guest_overruns[0] != refusals + 12) fail("guest 0 took a cut while it should drain");
    if (sticky_irqs[SRC_OVERRUN] != irqs + 1)
      fail($sformatf("%0d cut-overrun interrupts for repeated refusals, expected 1",
                     sticky_irqs[SRC_OVERRUN] - irqs));
    csr_read(SIDE_H, R_OVF, value);
    if (!value[1]) fail("cut overrun not set after the refusals");

    // cleared, then refused again in each of twelve cycles
    irqs = sticky_irqs[SRC_OVERRUN];
    csr_post(SIDE_H, R_OVF, 2, 0);
    csr_post_read(SIDE_H, R_EPOCH);
    repeat (12) csr_post(SIDE_H, R_CUT, 1, 0);
    wait_posted();
    wait_cycles(4);
    if (guest_overruns[0] != refusals + 24) fail("guest 0 took a cut while it should drain");
    if (sticky_irqs[SRC_OVERRUN] != irqs + 1)
      fail($sformatf("%0d cut-overrun interrupts after a clear, expected 1",
                     sticky_irqs[SRC_OVERRUN] - irqs));

    // every further refusal meets a clear in the cycle in which it sets the status
    irqs = sticky_irqs[SRC_OVERRUN];
    at_clear = sticky_rises_at_clear[SRC_OVERRUN];
    consume = 0;
    clear_at_set = 5'b00010;
    repeat (6) csr_post(SIDE_H, R_CUT, 1, 0);
    wait_posted();
    wait_cycles(4);
    clear_at_set = '0;
    consume = 1;
    if (guest_overruns[0] != refusals + 30) fail("guest 0 took a cut while it should drain");
    if (sticky_irqs[SRC_OVERRUN] != irqs + 6)
      fail($sformatf("%0d cut-overrun interrupts for six sets that each met a clear, expected 6",
                     sticky_irqs[SRC_OVERRUN] - irqs));
    if (sticky_rises_at_clear[SRC_OVERRUN] != at_clear + 6)
      fail("the refusals did not meet a set status and a clear");
    wait_closed();
  endtask

  // host containment declares overflow for every guest in each cycle it lasts
  task automatic contain_host(int unsigned cycles);
    @(posedge clk);
    host_contained <= 1'b1;
    repeat (cycles) @(posedge clk);
    host_contained <= 1'b0;
    wait_cycles(4);
  endtask

  // The overflow interrupt is raised once over repeated declarations, again once every
  // guest's overflow was cleared, and in each cycle whose declaration meets a clear.
  task automatic test_irq_overflow();
    bit [31:0] value;
    int unsigned irqs;
    int unsigned at_clear;
    make_regions(30);
    traffic_on = 1;
    wait_cycles(400);

    irqs = sticky_irqs[SRC_OVF];
    contain_host(5);
    wait_cycles(20);
    contain_host(3);
    if (sticky_sets[SRC_OVF] < 8) fail("too few overflow declarations");
    if (sticky_irqs[SRC_OVF] != irqs + 1)
      fail($sformatf("%0d overflow interrupts for repeated declarations, expected 1",
                     sticky_irqs[SRC_OVF] - irqs));
    csr_read(SIDE_C, R_OVF, value);
    if (!value[0]) fail("sticky overflow not set after the declarations");

    // every guest cleared, then declared again
    for (int g = 0; g < GUESTS; g++) csr_post(SIDE_H, bank(g, R_OVF), 1, 0);
    wait_posted();
    csr_read(SIDE_C, R_GUEST_OVF, value);
    if (value[MAX_GUESTS-1:0] != 0) fail("overflow of some guest did not clear");
    irqs = sticky_irqs[SRC_OVF];
    contain_host(4);
    if (sticky_irqs[SRC_OVF] != irqs + 1)
      fail($sformatf("%0d overflow interrupts after the clears, expected 1",
                     sticky_irqs[SRC_OVF] - irqs));

    // guest 0's overflow cleared in each cycle of a declaration
    irqs = sticky_irqs[SRC_OVF];
    at_clear = sticky_rises_at_clear[SRC_OVF];
    clear_at_set = 5'b00001;
    contain_host(3);
    clear_at_set = '0;
    if (sticky_irqs[SRC_OVF] != irqs + 3)
      fail($sformatf("%0d overflow interrupts for three declarations that each met a clear, expected 3",
                     sticky_irqs[SRC_OVF] - irqs));
    if (sticky_rises_at_clear[SRC_OVF] != at_clear + 3)
      fail("the declarations did not meet a set status and a clear");
    wait_closed();
  endtask

  // traffic with host cuts, each of which frees bins for the writes that wait
  task automatic wait_park_starts(int unsigned count, string what);
    int unsigned target;
    int unsigned limit;
    target = sticky_sets[SRC_POOL] + count;
    limit = cycle + 40000;
    traffic_on = 1;
    while (sticky_sets[SRC_POOL] < target && cycle < limit) begin
      wait_cycles(400);
      if (!model.guests[0].draining) csr_write(SIDE_H, R_CUT, 1);
    end
    traffic_on = 0;
    if (sticky_sets[SRC_POOL] < target) fail($sformatf("%s: too few writes waited for a bin", what));
  endtask

  // Pool full: set once over several stalls, read in bank 0 only, cleared, set again, and
  // raised at each stall whose start meets a clear.
  task automatic test_irq_pool();
    bit [31:0] value;
    int unsigned irqs;
    int unsigned at_clear;
    make_regions(48);
    irqs = sticky_irqs[SRC_POOL];
    wait_park_starts(3, "first stalls");
    cut_now();
    wait_closed();
    if (sticky_irqs[SRC_POOL] != irqs + 1)
      fail($sformatf("%0d pool-full interrupts over %0d stalls, expected 1",
                     sticky_irqs[SRC_POOL] - irqs, sticky_sets[SRC_POOL]));
    csr_read(SIDE_H, R_OVF, value);
    if (!value[4]) fail("TRK_OVF bit 4 not set after the stalls");
    csr_read(SIDE_C, bank(1, R_OVF), value);
    if (value[4]) fail("TRK_OVF bit 4 set in bank 1");

    // software clears it, and the next stall sets it again. In the x16 build the clear comes
    // from the host's low lane and a chassis read of the same cycle already sees it.
    if (LANES > 1) begin
      cross_read(0, 0, R_OVF, 32'h10, 0, R_OVF, value);
      if (value[4]) fail("TRK_OVF bit 4 read set in the cycle of the host's clear");
    end else begin
      csr_write(SIDE_C, R_OVF, 32'h10);
    end
    csr_read(SIDE_H, R_OVF, value);
    if (value[4]) fail("TRK_OVF bit 4 did not clear");
    irqs = sticky_irqs[SRC_POOL];
    wait_park_starts(2, "stalls after the clear");
    cut_now();
    wait_closed();
    if (sticky_irqs[SRC_POOL] != irqs + 1)
      fail($sformatf("%0d pool-full interrupts after the clear, expected 1",
                     sticky_irqs[SRC_POOL] - irqs));

    // each stall's start meets a clear of the set status
    irqs = sticky_irqs[SRC_POOL];
    at_clear = sticky_rises_at_clear[SRC_POOL];
    consume = 0;
    clear_at_set = 5'b10000;
    wait_park_starts(3, "stalls with clears");
    wait_cycles(2);
    clear_at_set = '0;
    consume = 1;
    if (sticky_irqs[SRC_POOL] - irqs < 3)
      fail($sformatf("%0d pool-full interrupts for three stalls that each met a clear",
                     sticky_irqs[SRC_POOL] - irqs));
    if (sticky_rises_at_clear[SRC_POOL] - at_clear < 3)
      fail("the stalls did not meet a set status and a clear");
    cut_now();
    wait_closed();
  endtask

  // timer cuts: low-half carry, register cut in the firing cycle, periodic cuts
  task automatic test_timer();
    longint unsigned start;
    bit [31:0] value;
    make_regions(20);
    traffic_on = 1;
    csr_write(SIDE_H, R_LOAD_LO, 32'hFFFF_FF00);
    csr_write(SIDE_H, R_LOAD_HI, 32'h0000_0007);
    csr_write(SIDE_H, R_CMP_LO, 32'h0000_0040);
    csr_write(SIDE_H, R_CMP_HI, 32'h0000_0008);
    csr_write(SIDE_C, R_TCTRL, 1);
    while (model.guests[0].cuts < 1) @(posedge clk);
    wait_closed();

    // register cut applied in the compare cycle; the driver issues one cycle after the push
    start = model.timer;
    csr_write(SIDE_H, R_CMP_HI, 32'(((start + 200) >> 32)));
    csr_write(SIDE_H, R_CMP_LO, 32'(start + 200));
    csr_write_at(SIDE_C, R_CUT, 1, start + 200);
    while (model.guests[0].cuts < 2) @(posedge clk);
    wait_cycles(2);
    if (sticky_sets[SRC_OVERRUN] != 0 || sticky_irqs[SRC_OVERRUN] != 0)
      fail("same-cycle cuts overran");
    if (model.guests[0].open_epochs[1].cut_time != start + 200)
      fail("same-cycle cut at the wrong time");
    wait_closed();

    // periodic cuts, some refused while the drain runs
    csr_write(SIDE_H, R_PERIOD, 1200);
    start = model.timer + 100;
    csr_write(SIDE_H, R_CMP_LO, 32'(start));
    csr_write(SIDE_H, R_CMP_HI, 32'(start >> 32));
    while (model.guests[0].cuts < 6) @(posedge clk);
    csr_write(SIDE_H, R_PERIOD, 3);
    while (model.guests[0].overruns < 3) @(posedge clk);
    csr_write(SIDE_H, R_TCTRL, 0);
    csr_read(SIDE_H, R_CMP_LO, value);
    if (value != 32'(model.cmp)) fail("CMP_LO differs from the model");
    wait_closed();
  endtask

  // pool full with a few bins, then a stall limit that discards
  task automatic test_pool();
    bit [31:0] value;
    make_regions(48);
    traffic_on = 1;
    wait_cycles(1500);
    cut_now();
    wait_closed();
    if (pool_irqs == 0) fail("no pool-full interrupt");
    csr_write(SIDE_H, R_STALL, 40);
    wait_cycles(1500);
    cut_now();
    wait_closed();
    csr_read(SIDE_H, R_DISCARD, value);
    if (value == 0) $display("no write was discarded at the stall limit");
    csr_write(SIDE_H, R_STALL, 0);
    csr_write(SIDE_H, R_OVF, 1);
    wait_cycles(800);
    cut_now();
    wait_closed();
  endtask

  // containment of the host side declares overflow for the open epoch of every guest and for
  // the draining epoch of every draining guest
  task automatic test_contained();
    bit [31:0] value;
    bit [MAX_GUESTS-1:0] set;
    set = '0;
    foreach (test_guests[i]) set[test_guests[i]] = 1;
    make_regions(20 * test_guests.size());
    traffic_on = 1;
    wait_cycles(500);
    if (test_guests.size() > 1) begin
      // some guests drain while the host is contained
      csr_write(SIDE_H, R_GUEST_CUT, 32'(set & 8'h55));
      wait_cycles($urandom_range(40, 5));
    end
    @(posedge clk);
    host_contained <= 1'b1;
    @(posedge clk);
    host_contained <= 1'b0;
    wait_closed();
    wait_cycles(300);
    if (set == 1) cut_now();
    else csr_write(SIDE_H, R_GUEST_CUT, 32'(set));
    wait_closed();
    csr_read(SIDE_H, R_OVF, value);
    if (!value[0]) fail("containment did not set the sticky overflow");
    csr_read(SIDE_C, R_GUEST_OVF, value);
    if (value != 32'((1 << GUESTS) - 1)) fail($sformatf("GUEST_OVF %h after containment", value));
    for (int g = 0; g < GUESTS; g++) csr_write(SIDE_H, bank(g, R_OVF), 1);
    csr_read(SIDE_C, R_GUEST_OVF, value);
    if (value != 0) fail("GUEST_OVF did not clear");
    wait_cycles(300);
    if (set == 1) cut_now();
    else csr_write(SIDE_H, R_GUEST_CUT, 32'(set));
    wait_closed();
  endtask

  // LP is held from a producer index on, so that guest's completion record waits at the port
  // while the host side is contained. Its epoch is still draining, so the record must carry
  // the overflow flag, which check_epoch asks of every epoch that the model marks lost.
  task automatic test_crec_contained();
    bit [MAX_GUESTS-1:0] set;
    int unsigned seen;
    set = '0;
    foreach (test_guests[i]) set[test_guests[i]] = 1;
    make_regions(10 * test_guests.size());
    traffic_on = 1;
    wait_cycles(400);
    held_guest = -1;
    hold_after_pidx = set;
    cut_guests(set);
    while (held_guest < 0) @(posedge clk);
    wait_cycles(8);
    if (close_state[held_guest] != WAIT_CREC || !model.guests[held_guest].draining)
      fail("the completion record is not waiting at the port");
    seen = crecs_seen[held_guest];
    contain_host(3);
    if (close_state[held_guest] != WAIT_CREC) fail("LP took the completion record while held");
    lp_hold_until = cycle;
    wait_closed();
    if (crecs_seen[held_guest] != seen + 1) fail("no completion record after the hold");
  endtask

  task automatic test_random();
    make_regions($urandom_range(200, 4));
    traffic_on = 1;
    repeat (8) begin
      case ($urandom_range(
          3
      ))
        0: cut_now();
        1: begin
          longint unsigned at;
          at = model.timer + $urandom_range(300, 3);
          csr_write(SIDE_H, R_CMP_HI, 32'(at >> 32));
          csr_write(SIDE_C, R_CMP_LO, 32'(at));
          csr_write(SIDE_H, R_TCTRL, 1);
        end
        2: begin
          cut_now();
          wait_cycles($urandom_range(40));
          cut_now();
        end
        default: lp_ready_pct = $urandom_range(100, 10);
      endcase
      wait_cycles($urandom_range(1500, 50));
    end
    csr_write(SIDE_H, R_TCTRL, 0);
    wait_closed();
  endtask

  // ---------------------------------------------------------------------------------------
  // tests of several guests

  function automatic bit [MAX_GUESTS-1:0] random_guest_set();
    bit [MAX_GUESTS-1:0] set;
    do begin
      set = '0;
      foreach (test_guests[i]) if ($urandom_range(1)) set[test_guests[i]] = 1;
    end while (set == 0);
    return set;
  endfunction

  // random cuts of random guest sets, through GUEST_CUT and the banks, some overlapping
  task automatic test_guests_basic();
    make_regions(80);
    traffic_on = 1;
    repeat (10) begin
      wait_cycles($urandom_range(1200, 100));
      cut_guests(random_guest_set());
      if ($urandom_range(3) == 0) begin
        wait_cycles($urandom_range(60));
        cut_guests(random_guest_set());
      end
    end
    wait_closed();
  endtask

  // A cut of a guest set while some of its guests drain: refused for those alone, with their
  // own overrun bits, and the others cut.
  task automatic test_guests_overrun();
    bit [31:0] value;
    bit [MAX_GUESTS-1:0] expected;
    make_regions(60);
    traffic_on = 1;
    wait_cycles(600);
    csr_write(SIDE_H, R_GUEST_CUT, 32'h0F);
    csr_write(SIDE_C, R_GUEST_CUT, 32'hFF);
    expected = '0;
    for (int g = 0; g < GUESTS; g++) if (guest_overruns[g] != 0) expected[g] = 1;
    if (expected == 0) $display("no guest was still draining at the second cut");
    if (model.guests[5].cuts != 1) fail("guest 5 did not cut with the set");
    wait_closed();
    csr_read(SIDE_H, R_GUEST_OVERRUN, value);
    if (value != 32'(expected)) fail($sformatf("GUEST_OVERRUN %h, expected %h", value, expected));
    for (int g = 0; g < GUESTS; g++) begin
      csr_read(SIDE_C, bank(g, R_OVF), value);
      if (value[1] != expected[g]) fail($sformatf("guest %0d TRK_OVF bit 1 wrong", g));
    end
    csr_write(SIDE_C, bank(1, R_OVF), 2);
    csr_read(SIDE_H, R_GUEST_OVERRUN, value);
    if (value[1]) fail("guest 1 cut overrun did not clear");
    cut_guests(8'hFF);
    wait_closed();
  endtask

  // Own enables. A clear cuts the guest and stops its tracking at the same TLP boundary, a
  // clear while the guest drains is refused, and a set is not a cut.
  task automatic test_guests_enable();
    bit [31:0] value;
    int unsigned cuts_before;
    make_regions(60);
    traffic_on = 1;
    wait_cycles(800);
    // guests 2 and 3 stop; their last epochs drain
    csr_write(SIDE_H, R_GUEST_EN, 32'(enables & ~8'h0C));
    if (model.guests[2].cuts != 1 || model.guests[3].cuts != 1) fail("enable clear did not cut");
    wait_cycles(500);
    wait_closed();
    // guest 4 is cut and, while it drains, software tries to stop it
    csr_write(SIDE_C, bank(4, R_CUT), 1);
    csr_write(SIDE_C, R_GUEST_EN, 32'(enables & ~8'h10));
    if (guest_overruns[4] != 0 && !enables[4]) fail("refused enable clear left the bit clear");
    wait_closed();
    // guests 2 and 3 start again, without a cut
    cuts_before = total_cuts();
    csr_write(SIDE_H, R_GUEST_EN, 32'(enables | 8'h0C));
    if (total_cuts() != cuts_before) fail("setting an own enable cut a guest");
    wait_cycles(800);
    cut_guests(8'hFF);
    wait_closed();
    csr_read(SIDE_H, R_GUEST_EN, value);
    if (value != 32'(enables)) fail("GUEST_EN differs from the model");
  endtask

  // the timer cuts the guests of TIMER_GUESTS only
  task automatic test_guests_timer();
    longint unsigned at;
    make_regions(60);
    traffic_on = 1;
    csr_write(SIDE_H, R_TIMER_GUESTS, 32'hA6);
    repeat (4) begin
      at = model.timer + $urandom_range(600, 200);
      csr_write(SIDE_H, R_CMP_HI, 32'(at >> 32));
      csr_write(SIDE_C, R_CMP_LO, 32'(at));
      csr_write(SIDE_H, R_TCTRL, 1);
      // a register cut of another set in the compare cycle
      if ($urandom_range(1)) csr_write_at(SIDE_C, R_GUEST_CUT, 32'h19, at);
      while (model.timer <= at + 2) @(posedge clk);
      csr_write(SIDE_H, R_TCTRL, 0);
      wait_closed();
      csr_write(SIDE_H, R_TIMER_GUESTS, $urandom_range(255));
    end
    if (model.guests[1].cuts == 0) fail("timer never cut guest 1");
  endtask

  task automatic test_guests_random();
    make_regions($urandom_range(200, 16));
    traffic_on = 1;
    repeat (12) begin
      case ($urandom_range(
          5
      ))
        0: cut_guests(random_guest_set());
        1: begin
          longint unsigned at;
          at = model.timer + $urandom_range(300, 3);
          csr_write(SIDE_H, R_TIMER_GUESTS, 32'(random_guest_set()));
          csr_write(SIDE_H, R_CMP_HI, 32'(at >> 32));
          csr_write(SIDE_C, R_CMP_LO, 32'(at));
          csr_write(SIDE_H, R_TCTRL, 1);
        end
        2: begin
          cut_guests(random_guest_set());
          wait_cycles($urandom_range(40));
          cut_guests(random_guest_set());
        end
        3: csr_write($urandom_range(1), R_GUEST_EN, 32'(enables ^ random_guest_set()));
        4: cut_guests(8'hFF);
        default: lp_ready_pct = $urandom_range(100, 10);
      endcase
      wait_cycles($urandom_range(1500, 50));
    end
    csr_write(SIDE_H, R_TCTRL, 0);
    wait_closed();
    csr_write(SIDE_H, R_GUEST_EN, 32'hFF);
  endtask

  // ---------------------------------------------------------------------------------------
  // RING_BASE, CREC_ADDR and PIDX_ADDR written while guests 7 and 2 drain

  task automatic wait_posted();
    for (int chan = 0; chan < CHANNELS; chan++) begin
      while (csr_queue[chan].size() != 0) @(posedge clk);
    end
    wait_cycles(2);
  endtask

  task automatic fill_guests(int unsigned guests[$]);
    test_guests = guests;
    make_regions(16 * guests.size());
    write_regions(2);
    quiesce();
  endtask

  task automatic arm_points(bit [MAX_GUESTS-1:0] set);
    arm_between = set;
    arm_close = set;
    arm_crec = set;
  endtask

  task automatic test_ring_base_in_drain();
    bit [31:0] low;
    bit [31:0] high;
    exact = 1;
    consume = 0;

    // own address sets for every guest, so that no ring of setup's lies among them
    for (int g = 0; g < GUESTS; g++) post_addresses(g, g % 2, 0);
    wait_posted();

    // Both drain. Guest 7's RING_BASE is written in the cycle of the cut, the rest just after
    // it, and both get new sets again between record writes and before the producer index
    // and the completion record.
    fill_guests('{7, 2});
    csr_post(SIDE_H, R_GUEST_CUT, 'h84, 0);
    post_addresses(7, SIDE_C, 0);
    post_addresses(2, SIDE_H, 0);
    arm_points(8'h84);
    wait_posted();
    csr_read(SIDE_H, bank(7, R_BASE_LO), low);
    csr_read(SIDE_C, bank(7, R_BASE_HI), high);
    if (!model.guests[7].draining) fail("guest 7 ended its drain before the read-back");
    if ({high, low} != model.guests[7].ring_base)
      fail($sformatf("guest 7 RING_BASE reads %h during the drain, expected %h", {high, low},
                     model.guests[7].ring_base));
    wait_closed();
    arm_points('0);

    // Guest 7 drains alone, and LP is held until its first record write waits at the port.
    // Both guests get new sets then, guest 2 without a drain.
    fill_guests('{7});
    lp_hold_until = '1;
    csr_post(SIDE_C, bank(7, R_CUT), 1, 0);
    while (!lp.valid[0]) @(posedge clk);
    post_addresses(7, SIDE_H, 0);
    post_addresses(2, SIDE_C, 1);
    wait_posted();
    if (!model.guests[7].draining || model.guests[2].draining)
      fail("guest 2 was not written while guest 7 alone drained");
    lp_hold_until = cycle;
    arm_points(8'h80);
    wait_closed();
    arm_points('0);

    // both use the sets of the last drain, and get new ones at every point again
    fill_guests('{7, 2});
    csr_post(SIDE_C, R_GUEST_CUT, 'h84, 0);
    arm_points(8'h84);
    wait_posted();
    wait_closed();
    arm_points('0);

    // and one more epoch each with the sets of that drain
    fill_guests('{2, 7});
    csr_post(SIDE_H, R_GUEST_CUT, 'h84, 0);
    wait_posted();
    wait_closed();

    check_points(7, '{POINT_CUT: 3'b001, POINT_BEFORE_RECORDS: 3'b111,
                     POINT_BETWEEN_RECORDS: 3'b111, POINT_BEFORE_PIDX: 3'b111,
                     POINT_BEFORE_CREC: 3'b111, default: 3'b000});
    check_points(2, '{POINT_BEFORE_RECORDS: 3'b111,
                     POINT_BETWEEN_RECORDS: 3'b111, POINT_BEFORE_PIDX: 3'b111,
                     POINT_BEFORE_CREC: 3'b111, default: 3'b000});
  endtask

  // every register in each point asked for was written there at least once
  // ---------------------------------------------------------------------------------------
  // x16 build: two lanes per side

  function automatic void need_x16();
    if (LANES < 2) fail($sformatf("test %s needs the x16 build", test_name));
  endfunction

  // Single-half writes of one guest at up to two per beat, a quarter of them bad, so both
  // lanes raise and drop pending counts of one guest and parity in one cycle. The pages of
  // every epoch come from the model, and a count that missed an event of the second lane
  // ends a drain early (pages lost) or never (watchdog).
  task automatic test_x16_pend();
    need_x16();
    max_beats = 1;
    bad_pct = 25;
    load_pct = 100;
    make_regions(6);
    traffic_on = 1;
    repeat (12) begin
      wait_cycles($urandom_range(900, 200));
      cut_now();
      if ($urandom_range(1)) begin
        // a cut right after the last one's drain, with writes of both parities in flight
        wait_closed();
        cut_now();
      end
    end
    traffic_on = 0;
    wait_closed();
    $display("both lanes in one cycle, one guest and parity: %0d increments, %0d drops, %0d descriptors",
             pairs_inc, pairs_drop, pairs_desc);
    if (pairs_inc == 0 || pairs_drop == 0 || pairs_desc == 0)
      fail("the traffic never put both lanes' events of one guest and parity in one cycle");
  endtask

  // the state of guest g's own registers as the model has it, compared through reads
  task automatic check_guest(int unsigned g, int unsigned overruns_before, string what);
    bit [31:0] value;
    csr_read(SIDE_H, bank(g, R_EPOCH), value);
    if (value != model.guests[g].epoch)
      fail($sformatf("%s: guest %0d EPOCH %0d, expected %0d", what, g, value,
                     model.guests[g].epoch));
    csr_read(SIDE_C, bank(g, R_OVF), value);
    if (value[1] != (guest_overruns[g] != overruns_before))
      fail($sformatf("%s: guest %0d cut overrun %0d, expected %0d", what, g, value[1],
                     guest_overruns[g] != overruns_before));
    csr_read(SIDE_H, R_GUEST_EN, value);
    if (value != 32'(enables))
      fail($sformatf("%s: GUEST_EN %h, expected %h", what, value, enables));
    if (value[1]) csr_write(SIDE_C, bank(g, R_OVF), 2);
  endtask

  // two operations on two channels in one cycle
  task automatic post_pair(int side0, int lane0, int unsigned offset0, bit [31:0] data0,
                           int side1, int lane1, int unsigned offset1, bit [31:0] data1);
    csr_post(side0, offset0, 32'(data0), 0, lane0);
    csr_post(side1, offset1, 32'(data1), 0, lane1);
    wait_posted();
  endtask

  // Two register writes per cycle, with the expected state from the model: two cuts, a cut
  // and an own-enable change, a cut and a ring address write, a cut and a write outside the
  // tracker, and high-lane reads that see the low lane's write.
  task automatic test_x16_regs();
    int unsigned prior;
    int unsigned cuts;
    int unsigned seconds;
    bit [31:0] value;
    bit [63:0] base;
    need_x16();
    make_regions(40);
    traffic_on = 1;
    wait_cycles(400);

    // two cuts of guest 1 from the host's lanes: one cut, the second refused
    wait_closed();
    prior = guest_overruns[1];
    cuts = model.guests[1].cuts;
    seconds = second_cuts;
    post_pair(SIDE_H, 0, bank(1, R_CUT), 1, SIDE_H, 1, bank(1, R_CUT), 1);
    if (model.guests[1].cuts != cuts + 1 || second_cuts != seconds + 1)
      fail("two cuts from the host's lanes were not one cut and one overrun in the model");
    check_guest(1, prior, "two host cuts");

    // GUEST_CUT in the chassis's low lane and guest 2's CUT in its high lane
    wait_closed();
    prior = guest_overruns[2];
    post_pair(SIDE_C, 0, R_GUEST_CUT, 32'h04, SIDE_C, 1, bank(2, R_CUT), 1);
    check_guest(2, prior, "GUEST_CUT and CUT from the chassis");

    // both sides' low lanes cut guest 3: one cut, as in release 1.1
    wait_closed();
    prior = guest_overruns[3];
    post_pair(SIDE_H, 0, bank(3, R_CUT), 1, SIDE_C, 0, bank(3, R_CUT), 1);
    if (guest_overruns[3] != prior) fail("cuts from both sides were refused in the model");
    check_guest(3, prior, "one cut from each side");

    // a cut, then a clear of the same guest's own enable: refused, the bit stays set
    wait_closed();
    prior = guest_overruns[4];
    post_pair(SIDE_C, 0, bank(4, R_CUT), 1, SIDE_C, 1, R_GUEST_EN, 32'(enables & ~8'h10));
    if (!enables[4]) fail("the model took an enable clear after a cut of the same cycle");
    check_guest(4, prior, "cut then enable clear");

    // a clear, then the bit set again: one cut, tracking on
    wait_closed();
    prior = guest_overruns[5];
    cuts = model.guests[5].cuts;
    post_pair(SIDE_C, 0, R_GUEST_EN, 32'(enables & ~8'h20), SIDE_C, 1, R_GUEST_EN,
              32'(enables));
    if (model.guests[5].cuts != cuts + 1 || !enables[5])
      fail("the model did not cut guest 5 and keep it enabled");
    check_guest(5, prior, "enable clear then set");

    // a clear, then a cut of the same guest: the clear cuts, the cut is refused
    wait_closed();
    prior = guest_overruns[6];
    post_pair(SIDE_H, 0, R_GUEST_EN, 32'(enables & ~8'h40), SIDE_H, 1, bank(6, R_CUT), 1);
    check_guest(6, prior, "enable clear then cut");
    csr_write(SIDE_H, R_GUEST_EN, 32'(enables | 8'h40));

    // a ring base written in the low lane and a cut in the high lane: the closing epoch
    // uses the new base; the other way round it keeps the old one
    wait_closed();
    base = model.guests[7].ring_base ^ 64'h0010_0000;
    post_pair(SIDE_H, 0, bank(7, R_BASE_LO), base[31:0], SIDE_H, 1, bank(7, R_CUT), 1);
    if (model.guests[7].open_epochs[model.guests[7].epoch - 1].ring_base != base)
      fail("the model's closing epoch of guest 7 did not take the new ring base");
    wait_closed();
    base = model.guests[7].ring_base ^ 64'h0020_0000;
    post_pair(SIDE_C, 0, bank(7, R_CUT), 1, SIDE_C, 1, bank(7, R_BASE_LO), base[31:0]);
    if (model.guests[7].open_epochs[model.guests[7].epoch - 1].ring_base == base)
      fail("the model's closing epoch of guest 7 took a base written after its cut");
    wait_closed();

    // an address write and a cut from different sides: the closing epoch keeps the old base
    wait_closed();
    base = model.guests[5].ring_base ^ 64'h0010_0000;
    post_pair(SIDE_H, 0, bank(5, R_BASE_LO), base[31:0], SIDE_C, 1, bank(5, R_CUT), 1);
    if (model.guests[5].open_epochs[model.guests[5].epoch - 1].ring_base == base)
      fail("the model's closing epoch of guest 5 took a base written by the other side");

    // GUEST_EN from both sides: the chassis's value decides, the host's clear does nothing
    wait_closed();
    prior = guest_overruns[1];
    cuts = model.guests[1].cuts;
    post_pair(SIDE_H, 0, R_GUEST_EN, 32'(enables & ~8'h02), SIDE_C, 1, R_GUEST_EN,
              32'(enables));
    if (model.guests[1].cuts != cuts || !enables[1])
      fail("the model took the host's GUEST_EN clear beside a chassis GUEST_EN write");
    check_guest(1, prior, "GUEST_EN from both sides");

    // a cut and a write outside the tracker, standing in for a window commit
    prior = guest_overruns[0];
    post_pair(SIDE_C, 0, R_CUT, 1, SIDE_C, 1, 32'(RB_XLAT_C) - 32'(RB_TRACKER) + 'h18,
              32'h1);
    check_guest(0, prior, "cut and a window commit");

    // high-lane reads in the cycle of a low-lane write of the same side
    wait_closed();
    csr_post(SIDE_H, R_STALL, 32'h0000_0123, 0, 0);
    csr_post_read(SIDE_H, R_STALL, 1);
    csr_post_read(SIDE_C, R_STALL, 0);
    wait_posted();
    while (read_result[chan_of(SIDE_H, 1)].size() == 0 || read_result[chan_of(SIDE_C)].size() == 0)
      @(posedge clk);
    value = read_result[chan_of(SIDE_H, 1)].pop_front();
    if (value != 32'h123) fail($sformatf("host high lane read STALL %h, expected 123", value));
    value = read_result[chan_of(SIDE_C)].pop_front();
    if (value != 32'h123)
      fail($sformatf("chassis read STALL %h in the host's write cycle, expected 123", value));
    csr_write(SIDE_H, R_STALL, 0);

    csr_post(SIDE_C, bank(2, R_CUT), 1, 0, 0);
    csr_post_read(SIDE_C, bank(2, R_EPOCH), 1);
    wait_posted();
    while (read_result[chan_of(SIDE_C, 1)].size() == 0) @(posedge clk);
    value = read_result[chan_of(SIDE_C, 1)].pop_front();
    if (value != model.guests[2].epoch)
      fail($sformatf("chassis high lane read EPOCH %0d after the low lane's cut, expected %0d",
                     value, model.guests[2].epoch));

    wait_closed();
    csr_post(SIDE_H, R_GUEST_EN, 32'(enables & ~8'h80), 0, 0);
    csr_post_read(SIDE_H, R_GUEST_EN, 1);
    wait_posted();
    while (read_result[chan_of(SIDE_H, 1)].size() == 0) @(posedge clk);
    value = read_result[chan_of(SIDE_H, 1)].pop_front();
    if (value != 32'(enables))
      fail($sformatf("host high lane read GUEST_EN %h after the low lane's clear, expected %h",
                     value, enables));
    csr_write(SIDE_H, R_GUEST_EN, 32'(enables | 8'h80));
    wait_closed();
    $display("%0d second cuts refused", second_cuts);
  endtask

  // a host write and a chassis read of one register in one cycle, and what the read returned
  task automatic cross_read(int host_lane, int chassis_lane, int unsigned write_offset,
                            bit [63:0] data, bit wide, int unsigned read_offset,
                            output bit [31:0] value);
    csr_post(SIDE_H, write_offset, data, wide, host_lane);
    csr_post_read(SIDE_C, read_offset, chassis_lane);
    wait_posted();
    while (read_result[chan_of(SIDE_C, chassis_lane)].size() == 0) @(posedge clk);
    value = read_result[chan_of(SIDE_C, chassis_lane)].pop_front();
  endtask

  // Chassis reads in the cycle of the host's writes to the same registers: the ring base,
  // GUEST_EN, the overflow and overrun clears of TRK_OVF and the counter clears. Every pair
  // of a host lane and a chassis lane is run, the two low lanes and the two high lanes
  // among them. The register reference checks every read, and each read is also compared
  // here with the value that the host's write leaves.
  task automatic test_x16_cross_reads();
    bit [31:0] value;
    bit [63:0] old_base;
    bit [63:0] new_base;
    bit [MAX_GUESTS-1:0] enables_before;
    int unsigned cuts;
    int unsigned pairs[4][2] = '{'{0, 0}, '{1, 1}, '{0, 1}, '{1, 0}};
    need_x16();
    make_regions(40);
    traffic_on = 1;
    wait_cycles(400);

    foreach (pairs[i]) begin
      int host_lane;
      int chassis_lane;
      string pair;
      host_lane = pairs[i][0];
      chassis_lane = pairs[i][1];
      pair = $sformatf("host lane %0d, chassis lane %0d", host_lane, chassis_lane);

      // RING_BASE of guest 7, both halves moved and then put back
      wait_closed();
      old_base = model.guests[7].ring_base;
      new_base = old_base ^ 64'h0000_4000_0010_0000;
      cross_read(host_lane, chassis_lane, bank(7, R_BASE_LO), new_base, 1, bank(7, R_BASE_HI),
                 value);
      if (value != new_base[63:32])
        fail($sformatf("%s: RING_BASE_HI read %h, expected %h", pair, value, new_base[63:32]));
      cross_read(host_lane, chassis_lane, bank(7, R_BASE_LO), old_base, 1, bank(7, R_BASE_LO),
                 value);
      if (value != old_base[31:0])
        fail($sformatf("%s: RING_BASE_LO read %h, expected %h", pair, value, old_base[31:0]));

      // GUEST_EN: a clear that cuts guest 4, then the bit set again
      wait_closed();
      enables_before = enables;
      cuts = model.guests[4].cuts;
      cross_read(host_lane, chassis_lane, R_GUEST_EN, 32'(enables_before & ~8'h10), 0, R_GUEST_EN,
                 value);
      if (value != 32'(enables_before & ~8'h10))
        fail($sformatf("%s: GUEST_EN read %h after the host's clear, expected %h", pair, value,
                       enables_before & ~8'h10));
      if (model.guests[4].cuts != cuts + 1) fail($sformatf("%s: the clear did not cut guest 4",
                                                           pair));
      wait_closed();
      cross_read(host_lane, chassis_lane, R_GUEST_EN, 32'(enables_before), 0, R_GUEST_EN, value);
      if (value != 32'(enables_before))
        fail($sformatf("%s: GUEST_EN read %h after the host's set, expected %h", pair, value,
                       enables_before));

      // TRK_OVF of guest 6 with overflow (a host containment) and overrun (two cuts from the
      // host's lanes) both set, then cleared
      wait_closed();
      @(posedge clk);
      host_contained <= 1'b1;
      @(posedge clk);
      host_contained <= 1'b0;
      wait_closed();
      post_pair(SIDE_H, 0, bank(6, R_CUT), 1, SIDE_H, 1, bank(6, R_CUT), 1);
      wait_closed();
      csr_read(SIDE_C, bank(6, R_OVF), value);
      if (value[1:0] != 2'b11)
        fail($sformatf("%s: guest 6 TRK_OVF %h before the clear, both bits expected", pair,
                       value));
      cross_read(host_lane, chassis_lane, bank(6, R_OVF), 32'h3, 0, bank(6, R_OVF), value);
      if (value[1:0] != 2'b00)
        fail($sformatf("%s: guest 6 TRK_OVF read %h in the cycle of the host's clear", pair,
                       value));

      // RECORDS_CNT and EPOCHS_CNT of guest 6 cleared while no drain runs
      wait_closed();
      csr_read(SIDE_C, bank(6, R_EPOCHS), value);
      if (value == 0) fail($sformatf("%s: guest 6 EPOCHS_CNT is 0 before the clear", pair));
      cross_read(host_lane, chassis_lane, bank(6, R_EPOCHS), 0, 0, bank(6, R_EPOCHS), value);
      if (value != 0)
        fail($sformatf("%s: EPOCHS_CNT read %0d in the cycle of the host's clear", pair, value));
      crecs_seen[6] = 0;
      csr_read(SIDE_C, bank(6, R_RECORDS), value);
      if (value == 0) fail($sformatf("%s: guest 6 RECORDS_CNT is 0 before the clear", pair));
      cross_read(host_lane, chassis_lane, bank(6, R_RECORDS), 0, 0, bank(6, R_RECORDS), value);
      if (value != 0)
        fail($sformatf("%s: RECORDS_CNT read %0d in the cycle of the host's clear", pair,
                       value));
      records_seen[6] = 0;
    end
    $display("%0d reads decided by a lower channel's write of their cycle, %0d of them by the other side's",
             reads_forwarded, reads_forwarded_cross);
    if (reads_forwarded_cross < 4 * $size(pairs))
      fail("the register reference saw too few reads decided by the other side's writes");
  endtask

  task automatic check_points(int unsigned g, bit [2:0] wanted[POINT_WITH_CLOSE+1]);
    foreach (wanted[p]) begin
      drain_point_e point;
      point = drain_point_e'(p);
      if ((points_hit[g][p] & wanted[p]) != wanted[p])
        fail($sformatf("guest %0d: address registers %b not all written at %s, only %b", g,
                       wanted[p], point.name(), points_hit[g][p]));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  initial begin
    int unsigned value;
    int unsigned ring;
    errors = 0;
    model = new();
    mem = new();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    watchdog_cycles = 200000;
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    load_pct = 40;
    lp_ready_pct = 80;
    bad_pct = 2;
    max_beats = 5;
    consume = 1;
    ring = 4096;
    cfg_h = '0;
    cfg_h.bdf = 16'h1A08;
    cfg_h.max_payload = 3'($urandom_range(3));
    if ($value$plusargs("MPS=%d", value)) cfg_h.max_payload = 3'(value);
    if ($value$plusargs("LOAD=%d", value)) load_pct = value;
    if ($value$plusargs("LP_READY=%d", value)) lp_ready_pct = value;
    if ($value$plusargs("READ_LAT=%d", value)) dut.u_core.read_latency = value;
    if ($value$plusargs("BINS=%d", value)) dut.u_core.bins_usable = value;
    if ($value$plusargs("RING=%d", value)) ring = value;
    ring_pressure = $test$plusargs("RING_PRESSURE");
    host_contained = 1'b0;
    traffic_on = 0;
    test_guests = '{0};

    rst_n = 1'b0;
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (test_name == "reset_values") check_reset_values();
    setup(ring);
    if ($test$plusargs("GUESTS_ALL")) use_guests('{0, 1, 2, 3, 4, 5, 6, 7});

    case (test_name)
      "basic", "reset_values": test_basic();
      "exact": test_exact();
      "short_epochs": test_short_epochs();
      "dense256": test_drain_time(6, "trk_cut_to_crec_lp_cycles");
      "mixed256": test_drain_time(0, "trk_cut_to_crec_lp_cycles");
      "guests_dense256": test_drain_time(6, "trk_guests_cut_to_last_crec_lp_cycles");
      "guests_mixed256": test_drain_time(0, "trk_guests_cut_to_last_crec_lp_cycles");
      "ring_overflow": test_ring_overflow();
      "overrun": test_overrun();
      "irq_overrun": test_irq_overrun();
      "irq_overflow": test_irq_overflow();
      "irq_pool": test_irq_pool();
      "timer": test_timer();
      "pool": test_pool();
      "contained": test_contained();
      "crec_contained": test_crec_contained();
      "random": test_random();
      "guests_basic": test_guests_basic();
      "guests_overrun": test_guests_overrun();
      "guests_enable": test_guests_enable();
      "guests_timer": test_guests_timer();
      "guests_random": test_guests_random();
      "ring_base_in_drain": test_ring_base_in_drain();
      "x16_pend": test_x16_pend();
      "x16_regs": test_x16_regs();
      "x16_cross_reads": test_x16_cross_reads();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    quiesce();
    wait_closed();
    cut_guests(MAX_GUESTS'((1 << GUESTS) - 1));
    wait_closed();
    check_counters();
    for (int g = 0; g < GUESTS; g++) begin
      if (close_state[g] != WAIT_RECORDS) fail($sformatf("guest %0d did not finish", g));
    end
    wait_cycles(4);
    for (int src = 0; src < STICKY_SOURCES; src++) begin
      sticky_src_e name;
      name = sticky_src_e'(src);
      if (sticky_expected[src].size() != 0) fail($sformatf("%s: rise without interrupt", name.name()));
      $display("%s: %0d sets, %0d rises (%0d of them in the cycle of a clear), %0d interrupts",
               name.name(), sticky_sets[src], sticky_rises[src], sticky_rises_at_clear[src],
               sticky_irqs[src]);
    end
    $display("%0d TLPs, %0d epochs of guest 0, longest cut to completion record %0d cycles",
             tlps_sent, crecs_seen[0], max_drain_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
