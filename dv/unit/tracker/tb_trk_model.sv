// Reference model of the tracker as seen from outside: epochs, cuts, the timer and compare,
// the expected pages per epoch, and the log ring contents.
package tb_trk_model_pkg;
  import nk_pkg::*;

  typedef bit [KEY_W+PAGE_IDX_W-1:0] page_id_t;

  function automatic page_id_t page_id(bit [KEY_W-1:0] key, int unsigned page);
    return {key, PAGE_IDX_W'(page)};
  endfunction

  // one closed epoch
  class epoch_rec;
    int unsigned number;
    longint unsigned cut_time;
    int unsigned cut_cycle;
    bit pages[page_id_t];
    bit lost;  // a write of this epoch was discarded or the host was contained
  endclass

  class trk_model;
    // timer and compare
    longint unsigned timer;
    longint unsigned cmp;
    int unsigned period;
    bit cmp_enable;

    // epochs
    int unsigned epoch;
    bit draining;
    int unsigned overruns;
    int unsigned cuts;
    epoch_rec open_epochs[int unsigned];
    int unsigned next_to_close;

    function new();
      reset();
    endfunction

    function void reset();
      timer = 0;
      cmp = 0;
      period = 0;
      cmp_enable = 0;
      epoch = 0;
      draining = 0;
      overruns = 0;
      cuts = 0;
      next_to_close = 0;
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

    // End of one cycle. Returns 1 for an accepted cut, 2 for a refused one, 0 for none.
    function int step(bit cut_write, bit load, longint unsigned load_value, bit cmp_write,
                      longint unsigned cmp_value, bit cmp_enable_next, int unsigned period_next,
                      int unsigned cycle);
      bit fire_timer;
      int result;
      fire_timer = cmp_enable && (timer == cmp);
      result = 0;
      if (cut_write || fire_timer) begin
        if (draining) begin
          overruns++;
          result = 2;
        end else begin
          open_epochs[epoch].cut_time  = timer;
          open_epochs[epoch].cut_cycle = cycle;
          epoch++;
          open_epochs[epoch] = new();
          open_epochs[epoch].number = epoch;
          draining = 1;
          cuts++;
          result = 1;
        end
      end
      if (fire_timer && period != 0) cmp = cmp + period;
      if (cmp_write) cmp = cmp_value;
      timer = load ? load_value : timer + 1;
      cmp_enable = cmp_enable_next;
      period = period_next;
      return result;
    endfunction

    function void epoch_irq();
      if (!draining) $error("model: epoch interrupt with no epoch draining");
      draining = 0;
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
