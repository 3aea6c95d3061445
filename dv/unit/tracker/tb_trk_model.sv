// Reference model of the tracker as seen from outside: the timer and compare, and per guest
// the epochs, cuts, own enable, the expected pages per epoch and the log ring contents.
package tb_trk_model_pkg;
  import nk_pkg::*;

  typedef bit [KEY_W+PAGE_IDX_W-1:0] page_id_t;

  function automatic page_id_t page_id(bit [KEY_W-1:0] key, int unsigned page);
    return {key, PAGE_IDX_W'(page)};
  endfunction

  typedef enum {
    LOG_RING_BASE,
    LOG_CREC_ADDR,
    LOG_PIDX_ADDR
  } log_address_e;

  // one closed epoch
  class epoch_rec;
    int unsigned number;
    longint unsigned cut_time;
    int unsigned cut_cycle;
    bit pages[page_id_t];
    bit lost;  // a write of this epoch was discarded or the host was contained
    // log addresses taken at the cut
    bit [63:0] ring_base;
    bit [63:0] crec_addr;
    bit [63:0] pidx_addr;
  endclass

  // epochs of one guest
  class guest_model;
    int unsigned epoch;
    bit draining;
    int unsigned overruns;
    int unsigned cuts;
    epoch_rec open_epochs[int unsigned];
    int unsigned next_to_close;
    // RING_BASE, CREC_ADDR and PIDX_ADDR as they read back
    bit [63:0] ring_base;
    bit [63:0] crec_addr;
    bit [63:0] pidx_addr;

    function new();
      reset();
    endfunction

    function void reset();
      epoch = 0;
      draining = 0;
      overruns = 0;
      cuts = 0;
      next_to_close = 0;
      ring_base = 0;
      crec_addr = 0;
      pidx_addr = 0;
      open_epochs.delete();
      open_epochs[0] = new();
      open_epochs[0].number = 0;
    endfunction

    function bit parity();
      return epoch[0];
    endfunction

    function void add_page(int unsigned ep, bit [KEY_W-1:0] key, int unsigned page);
      if (!open_epochs.exists(ep)) begin
        $error("model: page for unknown epoch %0d", ep);
        return;
      end
      open_epochs[ep].pages[page_id(key, page)] = 1;
    endfunction

    function void mark_lost(int unsigned ep);
      if (open_epochs.exists(ep)) open_epochs[ep].lost = 1;
    endfunction

    // epoch of a parity among the epochs still open for writes
    function int unsigned epoch_of_parity(bit p);
      if (epoch[0] == p) return epoch;
      return epoch - 1;
    endfunction

    // a cut at the end of this cycle: 1 taken, 2 refused
    function int cut(longint unsigned timer, int unsigned cycle);
      if (draining) begin
        overruns++;
        return 2;
      end
      open_epochs[epoch].cut_time  = timer;
      open_epochs[epoch].cut_cycle = cycle;
      open_epochs[epoch].ring_base = ring_base;
      open_epochs[epoch].crec_addr = crec_addr;
      open_epochs[epoch].pidx_addr = pidx_addr;
      epoch++;
      open_epochs[epoch] = new();
      open_epochs[epoch].number = epoch;
      draining = 1;
      cuts++;
      return 1;
    endfunction

    // One dword of an address register, applied after the cut of the same cycle. The low
    // bits that read 0 are dropped here.
    function void write_address(log_address_e which, bit high, bit [31:0] data);
      case (which)
        LOG_RING_BASE:
        if (high) ring_base[63:32] = data;
        else ring_base[31:0] = data & 32'hFFFF_FFF0;
        LOG_CREC_ADDR:
        if (high) crec_addr[63:32] = data;
        else crec_addr[31:0] = data & 32'hFFFF_FFE0;
        default:
        if (high) pidx_addr[63:32] = data;
        else pidx_addr[31:0] = data & 32'hFFFF_FFFC;
      endcase
    endfunction

    // The epoch whose log the guest writes now, which keeps the addresses of its cut. While
    // no epoch is closing, the registers stand in.
    function bit log_epoch_open();
      return next_to_close < epoch;
    endfunction

    function bit [63:0] log_ring_base();
      return log_epoch_open() ? open_epochs[next_to_close].ring_base : ring_base;
    endfunction

    function bit [63:0] log_crec_addr();
      return log_epoch_open() ? open_epochs[next_to_close].crec_addr : crec_addr;
    endfunction

    function bit [63:0] log_pidx_addr();
      return log_epoch_open() ? open_epochs[next_to_close].pidx_addr : pidx_addr;
    endfunction

    function void epoch_irq();
      if (!draining) $error("model: epoch interrupt with no epoch draining");
      draining = 0;
    endfunction
  endclass

  class trk_model;
    // timer and compare
    longint unsigned timer;
    longint unsigned cmp;
    int unsigned period;
    bit cmp_enable;

    guest_model guests[MAX_GUESTS];

    function new();
      foreach (guests[g]) guests[g] = new();
      reset();
    endfunction

    function void reset();
      timer = 0;
      cmp = 0;
      period = 0;
      cmp_enable = 0;
      foreach (guests[g]) guests[g].reset();
    endfunction

    // End of one cycle. The result per guest is 1 for an accepted cut, 2 for a refused one,
    // 0 for none.
    function void step(bit [MAX_GUESTS-1:0] cut_write, bit [MAX_GUESTS-1:0] timer_guests, bit load,
                       longint unsigned load_value, bit cmp_write, longint unsigned cmp_value,
                       bit cmp_enable_next, int unsigned period_next, int unsigned cycle,
                       output int result[MAX_GUESTS]);
      bit fire_timer;
      fire_timer = cmp_enable && (timer == cmp);
      foreach (guests[g]) begin
        result[g] = 0;
        if (cut_write[g] || (fire_timer && timer_guests[g]))
          result[g] = guests[g].cut(timer, cycle);
      end
      if (fire_timer && period != 0) cmp = cmp + period;
      if (cmp_write) cmp = cmp_value;
      timer = load ? load_value : timer + 1;
      cmp_enable = cmp_enable_next;
      period = period_next;
    endfunction
  endclass

  // host memory that receives the LP writes
  class host_memory;
    byte unsigned bytes[longint unsigned];

    function void write(longint unsigned addr, byte unsigned data[$]);
      foreach (data[i]) bytes[addr+i] = data[i];
    endfunction

    function bit [127:0] slot(longint unsigned addr);
      bit [127:0] value;
      for (int i = 0; i < 16; i++) begin
        if (!bytes.exists(addr + i)) begin
          $error("memory: ring byte at %h never written", addr + i);
          return '0;
        end
        value[8*i+:8] = bytes[addr+i];
      end
      return value;
    endfunction

    function bit [31:0] dword(longint unsigned addr);
      bit [31:0] value;
      for (int i = 0; i < 4; i++) begin
        value[8*i+:8] = bytes.exists(addr + i) ? bytes[addr+i] : 8'h00;
      end
      return value;
    endfunction
  endclass

endpackage
