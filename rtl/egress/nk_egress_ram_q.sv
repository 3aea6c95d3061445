// Queue in 1R1W RAM banks behind an output buffer of three entries per lane. An entry pushed
// into an empty queue goes straight to the buffer, so it is at the head in the next cycle.
// Otherwise the banks are read ahead, so the head can be popped in every cycle. An entry is
// read from the banks only in a cycle after it was written, so a bank never sees a read of
// the address it is writing. The pop comes late in the cycle from the arbiter, so nothing but
// the buffer's read side and counts depends on it. A push that goes into the banks (stored)
// reaches the head three cycles later at the earliest, and one that goes straight into the
// buffer in the next cycle. With two lanes the queue holds beat halves in two banks split by
// address (even, odd), takes and gives two entries per cycle at any alignment, and shows the
// arbiter its first four entries.
module nk_egress_ram_q #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    parameter int unsigned LANES = 1,
    // entry bits that the arbiter decides on, given selects of their own with two lanes
    parameter int unsigned CTRL_LSB = 0,
    parameter int unsigned CTRL_W = 0,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(LANES + 1),
    localparam int unsigned SLOTS = 3 * LANES,
    localparam int unsigned SLOT_W = $clog2(SLOTS + 1),
    localparam int unsigned HEADS = (LANES == 1) ? 1 : 2 * LANES
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] push,
    input logic [LANES-1:0][WIDTH-1:0] push_data,
    input logic [CNT_W-1:0] pop,
    output logic [HEADS-1:0] head_valid,
    output logic [HEADS-1:0][WIDTH-1:0] head_data,
    output logic empty,
    output logic stored,
    // for the start test of the two-lane queues
    output logic [SLOT_W-1:0] held,
    output logic bypass_only,
    output logic room_after_push
);

  localparam int unsigned BANK_W = $clog2(LANES);
  localparam int unsigned BANK_DEPTH = DEPTH / LANES;
  localparam int unsigned ROW_W = ADDR_W - BANK_W;
  localparam int unsigned RING_W = $clog2(SLOTS);

  function automatic int unsigned bank_of(input logic pointer_lsb);
    return (LANES == 1) ? 0 : int'(pointer_lsb);
  endfunction

  function automatic logic [ROW_W-1:0] row_of(input logic [ADDR_W-1:0] pointer);
    return ROW_W'(pointer >> BANK_W);
  endfunction

  function automatic logic [WIDTH-1:0] ctrl_mask();
    logic [WIDTH-1:0] mask;
    mask = '0;
    for (int b = 0; b < int'(CTRL_W); b++) mask[int'(CTRL_LSB)+b] = 1'b1;
    return mask;
  endfunction

  localparam logic [WIDTH-1:0] CTRL_BITS = ctrl_mask();

  function automatic logic [RING_W-1:0] next_slot(input logic [RING_W-1:0] index);
    return (index == RING_W'(SLOTS - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [RING_W-1:0] ring_add(input logic [RING_W-1:0] index,
                                                 input logic [CNT_W-1:0] step);
    logic [RING_W-1:0] result;
    result = index;
    for (int k = 0; k < LANES; k++) if (32'(step) > k) result = next_slot(result);
    return result;
  endfunction

  // pushes packed in order, lane 0 first
  logic [CNT_W-1:0] push_count;
  logic [LANES-1:0][WIDTH-1:0] packed_data;

  always_comb begin
    push_count = '0;
    for (int l = 0; l < LANES; l++) push_count += CNT_W'(push[l]);
    packed_data = push_data;
    if (!push[0]) packed_data[0] = push_data[LANES-1];
  end

  logic [ADDR_W:0] wr_ptr;
  logic [ADDR_W:0] fetch_ptr;
  logic [ADDR_W:0] ram_count;
  logic [CNT_W-1:0] in_flight;
  logic [SLOTS-1:0][WIDTH-1:0] slot;
  logic [SLOT_W-1:0] slot_count;
  logic [RING_W-1:0] slot_wr;

  // bypass what fits while the banks are idle, the rest goes to the banks
  logic [SLOT_W-1:0] free_slots;
  logic [CNT_W-1:0] bypass_count;
  logic [CNT_W-1:0] bank_write_count;
  logic [CNT_W-1:0] read_count;

  assign free_slots = SLOT_W'(SLOTS) - slot_count - SLOT_W'(in_flight);

  always_comb begin
    if (ram_count != '0 || in_flight != '0) begin
      bypass_count = '0;
    end else if (free_slots >= SLOT_W'(push_count)) begin
      bypass_count = push_count;
    end else begin
      bypass_count = CNT_W'(free_slots);
    end
    bank_write_count = push_count - bypass_count;

    // read ahead while the buffer will have room when the data lands
    read_count = '0;
    for (int n = 1; n <= LANES; n++) begin
      if (ram_count >= (ADDR_W + 1)'(n) && free_slots >= SLOT_W'(n)) read_count = CNT_W'(n);
    end
  end

  assign stored = bank_write_count != '0;

  // bank writes from wr_ptr on, of the last bank_write_count entries of the push
  logic [LANES-1:0] bank_wr_en;
  logic [LANES-1:0][ROW_W-1:0] bank_wr_addr;
  logic [LANES-1:0][WIDTH-1:0] bank_wr_data;
  logic [LANES-1:0] bank_rd_en;
  logic [LANES-1:0][ROW_W-1:0] bank_rd_addr;
  logic [LANES-1:0][WIDTH-1:0] bank_rd_data;

  always_comb begin
    bank_wr_en   = '0;
    bank_wr_addr = '0;
    bank_wr_data = '0;
    bank_rd_en   = '0;
    bank_rd_addr = '0;
    for (int k = 0; k < LANES; k++) begin
      logic [ADDR_W-1:0] wr_at;
      logic [ADDR_W-1:0] rd_at;
      wr_at = wr_ptr[ADDR_W-1:0] + ADDR_W'(k);
      rd_at = fetch_ptr[ADDR_W-1:0] + ADDR_W'(k);
      if (LANES == 1) begin
        bank_wr_en[0]   = bank_write_count != '0;
        bank_wr_addr[0] = row_of(wr_at);
        bank_wr_data[0] = push_data[0];
      end else begin
        // Address and data go to the banks in every cycle and only the enables wait for the
        // write count. The count is late, and the whole word and address behind it made the
        // bank inputs the x16 build's slowest path.
        bank_wr_en[bank_of(wr_at[0])] = 32'(bank_write_count) > k;
        bank_wr_addr[bank_of(wr_at[0])] = row_of(wr_at);
        bank_wr_data[bank_of(wr_at[0])] = (k == 0 && bypass_count == CNT_W'(1)) ?
            packed_data[LANES-1] : packed_data[k];
      end
      bank_rd_addr[bank_of(rd_at[0])] = row_of(rd_at);
      if (32'(read_count) > k) bank_rd_en[bank_of(rd_at[0])] = 1'b1;
    end
  end

  for (genvar b = 0; b < LANES; b++) begin : g_bank
    nk_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk(clk),
        .wr_en(bank_wr_en[b]),
        .wr_addr(bank_wr_addr[b]),
        .wr_data(bank_wr_data[b]),
        .rd_en(bank_rd_en[b]),
        .rd_addr(bank_rd_addr[b]),
        .rd_data(bank_rd_data[b])
    );
  end

  // The pointers step by precomputed sums. With two lanes the bank count is a register of its
  // own, because the pointers' difference put a subtraction, the read decision and an addition
  // in one path; with one lane it stays the difference.
  logic flight_odd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      fetch_ptr <= '0;
      in_flight <= '0;
      flight_odd <= 1'b0;
    end else begin
      for (int n = 1; n <= LANES; n++) begin
        if (bank_write_count == CNT_W'(n)) wr_ptr <= wr_ptr + (ADDR_W + 1)'(n);
        if (read_count == CNT_W'(n)) fetch_ptr <= fetch_ptr + (ADDR_W + 1)'(n);
      end
      in_flight  <= read_count;
      flight_odd <= fetch_ptr[0];
    end
  end

  if (LANES == 1) begin : g_count_diff
    assign ram_count = wr_ptr - fetch_ptr;
  end else begin : g_count_reg
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ram_count <= '0;
      end else begin
        ram_count <= ram_count + (ADDR_W + 1)'(bank_write_count) - (ADDR_W + 1)'(read_count);
      end
    end
  end

  // output buffer, a ring filled from the banks or the bypass
  logic [CNT_W-1:0] fill_count;
  logic [LANES-1:0][WIDTH-1:0] fill_data;

  always_comb begin
    fill_count = (in_flight != '0) ? in_flight : bypass_count;
    for (int k = 0; k < LANES; k++) begin
      fill_data[k] = (in_flight != '0) ? bank_rd_data[(int'(flight_odd)+k)%LANES] : packed_data[k];
    end
  end

  // The buffer count after each possible pop is formed from the fill, and the late pop only
  // selects among them.
  logic [LANES:0][SLOT_W-1:0] slot_count_after;

  always_comb begin
    for (int n = 0; n <= LANES; n++) begin
      slot_count_after[n] = slot_count + SLOT_W'(fill_count) - SLOT_W'(n);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_count <= '0;
      slot_wr <= '0;
    end else begin
      slot_count <= slot_count_after[pop];
      slot_wr <= ring_add(slot_wr, fill_count);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      logic [RING_W-1:0] at;
      at = slot_wr;
      for (int k = 0; k < LANES; k++) begin
        if (32'(fill_count) > k && at == RING_W'(i)) slot[i] <= fill_data[k];
        at = next_slot(at);
      end
    end
  end

  always_comb begin
    for (int h = 0; h < HEADS; h++) head_valid[h] = slot_count > SLOT_W'(h);
  end

  logic bank_idle;

  assign bank_idle = ram_count == '0 && in_flight == '0;
  assign empty = bank_idle && slot_count == '0;

  // no entry in the banks, on its way out of them, or going into them in this cycle
  assign bypass_only = bank_idle && bank_write_count == '0;
  assign room_after_push = slot_count + SLOT_W'(push_count) < SLOT_W'(SLOTS);

  if (LANES == 1) begin : g_head_index
    logic [RING_W-1:0] slot_rd;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_rd <= '0;
      end else if (pop != '0) begin
        slot_rd <= next_slot(slot_rd);
      end
    end

    assign head_data[0] = (slot_rd == 2'd2) ? slot[2] : (slot_rd == 2'd1) ? slot[1] : slot[0];
    assign held = '0;

  end else begin : g_head_select
    // Entries read from the banks in the last cycle count as held, because they are at the
    // head in the next cycle. The head is read through one-hot selects kept in registers, and
    // the CTRL bits have selects of their own, so the fields that the arbiter decides on do not
    // wait for the buffering of the wide data select.
    function automatic logic [SLOTS-1:0] ring_rotate(input logic [SLOTS-1:0] sel,
                                                     input int unsigned step);
      return (step == 0) ? sel : SLOTS'((sel << step) | (sel >> (SLOTS - step)));
    endfunction

    logic [SLOT_W-1:0] ahead;
    logic [HEADS-1:0][SLOTS-1:0] data_sel;
    logic [HEADS-1:0][SLOTS-1:0] ctrl_sel;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ahead <= '0;
      end else begin
        ahead <= slot_count_after[pop] + SLOT_W'(read_count);
      end
    end

    always_ff @(posedge clk) begin
      for (int h = 0; h < HEADS; h++) begin
        if (!rst_n) begin
          data_sel[h] <= SLOTS'(1) << h;
          ctrl_sel[h] <= SLOTS'(1) << h;
        end else begin
          data_sel[h] <= ring_rotate(data_sel[h], 32'(pop));
          ctrl_sel[h] <= ring_rotate(ctrl_sel[h], 32'(pop));
        end
      end
    end

    always_comb begin
      for (int h = 0; h < HEADS; h++) begin
        for (int b = 0; b < WIDTH; b++) begin
          logic [SLOTS-1:0] sel;
          sel = CTRL_BITS[b] ? ctrl_sel[h] : data_sel[h];
          head_data[h][b] = 1'b0;
          for (int i = 0; i < SLOTS; i++) head_data[h][b] |= sel[i] && slot[i][b];
        end
      end
    end

    assign held = ahead;
  end

endmodule
