// Behavioural stand-in for the tracker core with guests, testbench only. It keeps the bin map
// as an associative array keyed by {guest, window, region}, records each bin's owner, and
// models the timing that tracker control sees at nk_trk_if.
module nk_trk_core
  import nk_pkg::*;
#(
    // the guests are the testbench's to drive, so the count is not used here
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned GUESTS = MAX_GUESTS,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned LANES = 1
) (
    input logic clk,
    input logic rst_n,
    nk_desc_if.dst desc,
    output logic desc_left,
    nk_trk_if.core trk
);

  localparam int unsigned BIN_W = $clog2(NUM_BINS);
  localparam int unsigned SLOT_W = 1 + $clog2(NUM_SUBTABLES) + $clog2(SUBTABLE_DEPTH);
  localparam int unsigned INIT_CYCLES = 128;

  // knobs, set by the testbench
  int unsigned read_latency = 2;
  int unsigned clear_latency = 1;
  int unsigned free_latency = 2;
  int unsigned lookup_latency = 4;
  int unsigned bins_usable = NUM_BINS;
  int unsigned clr_ready_pct = 90;
  int unsigned free_ready_pct = 90;

  typedef struct {
    logic [TRK_KEY_W-1:0] key;
    logic [GUEST_W-1:0] guest;
    logic [PAGE_IDX_W-1:0] page;
    logic parity;
    int unsigned ready_at;
  } desc_t;

  typedef struct {
    int unsigned due;
    logic [BITMAP_WORDS-1:0][63:0] words;
    logic [TRK_KEY_W-1:0] key;
    logic [SLOT_W-1:0] slot;
  } read_t;

  typedef struct {
    int unsigned due;
    int unsigned bin;
    logic [GUEST_W-1:0] guest;
    logic parity;
    int unsigned page;
  } set_t;

  int unsigned cycle;
  desc_t queue[$];
  read_t reads[$];
  int unsigned clear_due[$];
  int unsigned free_due[$];
  set_t sets[$];
  logic [511:0] bitmap[2][NUM_BINS];
  logic flags[2][NUM_BINS];
  int key_bin[logic [TRK_KEY_W-1:0]];
  logic [TRK_KEY_W-1:0] bin_key[NUM_BINS];
  logic [GUEST_W-1:0] bin_owner[NUM_BINS];
  int unsigned bin_slot[NUM_BINS];
  int unsigned free_list[$];
  bit parked;
  int unsigned park_since;
  int unsigned discards;

  // A parked write of a draining guest's old epoch waits for a bin that no drain may free.
  // Like the core, we discard it once no bin of a draining guest's old parity is left.
  localparam int unsigned STRANDED_CYCLES = 64;

  function automatic bit old_flags_left();
    for (int b = 0; b < NUM_BINS; b++) begin
      if (trk.draining[bin_owner[b]] && flags[trk.old_parity[bin_owner[b]]][b]) return 1;
    end
    return 0;
  endfunction

  function automatic logic [BITMAP_WORDS-1:0][63:0] to_words(logic [511:0] bits);
    return bits;
  endfunction

  always @(posedge clk) begin
    logic [511:0] clr_bits;
    trk.bit_set <= 1'b0;
    trk.discard <= 1'b0;
    trk.discard_off <= 1'b0;
    trk.park_start <= 1'b0;
    trk.rd_data_valid <= 1'b0;
    trk.clr_done <= 1'b0;
    trk.free_done <= 1'b0;
    trk.free_taken <= 1'b0;
    desc_left <= 1'b0;

    if (!rst_n) begin
      cycle = 0;
      queue.delete();
      reads.delete();
      clear_due.delete();
      free_due.delete();
      sets.delete();
      key_bin.delete();
      free_list.delete();
      for (int b = 0; b < NUM_BINS; b++) begin
        if (b < bins_usable) free_list.push_back(b);
        bin_owner[b] = '0;
        for (int p = 0; p < 2; p++) begin
          bitmap[p][b] = 'x;
          flags[p][b]  = 1'b0;
        end
      end
      parked = 0;
      trk.init_done <= 1'b0;
      trk.parked <= 1'b0;
      trk.clr_ready <= 1'b0;
      trk.free_ready <= 1'b0;
    end else begin
      cycle++;
      if (cycle == INIT_CYCLES) begin
        for (int b = 0; b < NUM_BINS; b++) begin
          bitmap[0][b] = '0;
          bitmap[1][b] = '0;
        end
      end
      trk.init_done <= (cycle >= INIT_CYCLES);

      // bit writes scheduled last cycle land now
      while (sets.size() > 0 && sets[0].due <= cycle) begin
        set_t s;
        s = sets.pop_front();
        bitmap[s.parity][s.bin][s.page] = 1'b1;
        trk.bit_set <= 1'b1;
        trk.bit_set_guest <= s.guest;
        trk.bit_set_parity <= s.parity;
      end

      // drain read: snapshot now, flag cleared unless a bit write is in flight
      if (trk.rd_valid) begin
        read_t r;
        bit in_flight;
        r.due   = cycle + read_latency;
        r.words = to_words(bitmap[trk.rd_parity][trk.rd_bin]);
        r.key   = bin_key[trk.rd_bin];
        r.slot  = SLOT_W'(bin_slot[trk.rd_bin]);
        reads.push_back(r);
        in_flight = 0;
        foreach (sets[i]) begin
          if (sets[i].bin == trk.rd_bin && sets[i].parity == trk.rd_parity) in_flight = 1;
        end
        if (!in_flight) flags[trk.rd_parity][trk.rd_bin] = 1'b0;
      end
      if (reads.size() > 0 && reads[0].due <= cycle) begin
        read_t r;
        r = reads.pop_front();
        trk.rd_data_valid <= 1'b1;
        trk.rd_words <= r.words;
        trk.rd_key <= r.key;
        trk.rd_slot <= r.slot;
      end

      // masked clear
      if (trk.clr_valid && trk.clr_ready) begin
        clr_bits = trk.clr_mask;
        bitmap[trk.clr_parity][trk.clr_bin] &= ~clr_bits;
        clear_due.push_back(cycle + clear_latency);
      end
      if (clear_due.size() > 0 && clear_due[0] <= cycle) begin
        void'(clear_due.pop_front());
        trk.clr_done <= 1'b1;
      end
      trk.clr_ready <= ($urandom_range(99) < clr_ready_pct);

      // free request, validated against the map and both flags
      if (trk.free_valid && trk.free_ready) begin
        int unsigned b;
        b = trk.free_bin;
        if (key_bin.exists(
                trk.free_key
            ) && key_bin[trk.free_key] == b && !flags[0][b] && !flags[1][b] &&
                bin_slot[b] == trk.free_slot) begin
          key_bin.delete(trk.free_key);
          free_list.push_back(b);
          trk.free_taken <= 1'b1;
        end
        free_due.push_back(cycle + free_latency);
      end
      if (free_due.size() > 0 && free_due[0] <= cycle) begin
        void'(free_due.pop_front());
        trk.free_done <= 1'b1;
      end
      trk.free_ready <= ($urandom_range(99) < free_ready_pct);

      // descriptors, lane 0 first
      for (int lane = 0; lane < LANES; lane++) begin
        if (desc.valid[lane]) begin
          desc_t d;
          d.key = {desc.guest[lane], desc.key[lane]};
          d.guest = desc.guest[lane];
          d.page = desc.page[lane];
          d.parity = desc.parity[lane];
          d.ready_at = cycle + lookup_latency;
          queue.push_back(d);
        end
      end
      if (queue.size() > 0 && queue[0].ready_at <= cycle && trk.init_done) begin
        desc_t d;
        int b;
        d = queue[0];
        b = -1;
        if (key_bin.exists(d.key)) begin
          b = key_bin[d.key];
        end else if (free_list.size() > 0 && trk.enable) begin
          b = free_list.pop_front();
          key_bin[d.key] = b;
          bin_key[b] = d.key;
          bin_owner[b] = d.guest;
          bin_slot[b] = $urandom_range((1 << SLOT_W) - 1);
        end
        if (!trk.enable) begin
          void'(queue.pop_front());
          desc_left <= 1'b1;
          trk.discard <= 1'b1;
          trk.discard_off <= 1'b1;
          trk.discard_guest <= d.guest;
          trk.discard_parity <= d.parity;
        end else if (b >= 0) begin
          set_t s;
          void'(queue.pop_front());
          desc_left <= 1'b1;
          flags[d.parity][b] = 1'b1;
          s.due = cycle + 1;
          s.bin = b;
          s.guest = d.guest;
          s.parity = d.parity;
          s.page = d.page;
          sets.push_back(s);
          parked = 0;
        end else if (trk.ovf_sticky[d.guest]
            || (parked && trk.stall_limit != 0 && cycle - park_since >= trk.stall_limit)
            || (parked && cycle - park_since >= STRANDED_CYCLES && trk.draining[d.guest]
                && trk.old_parity[d.guest] == d.parity && !old_flags_left())) begin
          void'(queue.pop_front());
          desc_left <= 1'b1;
          trk.discard <= 1'b1;
          trk.discard_guest <= d.guest;
          trk.discard_parity <= d.parity;
          parked = 0;
        end else if (!parked) begin
          parked = 1;
          park_since = cycle;
          trk.park_start <= 1'b1;
        end
      end
      trk.parked <= parked;
    end

    for (int p = 0; p < 2; p++) begin
      for (int b = 0; b < NUM_BINS; b++) begin
        trk.nonempty[p][b] <= rst_n && flags[p][b];
      end
    end
    for (int b = 0; b < NUM_BINS; b++) trk.owner[b] <= rst_n ? bin_owner[b] : '0;
  end

endmodule
