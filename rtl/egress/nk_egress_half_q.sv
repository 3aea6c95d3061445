// Queue of beat halves for the x16 build: two 1R1W banks split by half address (even, odd)
// behind a six-entry output buffer, so it takes two halves and gives two halves per cycle at
// any alignment. As in the x8 queue, a push into an empty queue goes straight to the buffer
// and is at the head in the next cycle, and otherwise the banks are read ahead. The first half
// to go to the banks has six entries ahead of it, and the egress queue's start test covers
// the halves that follow it there with fewer. The head is read through one-hot selects kept
// in registers, and the entry bits [CTRL_LSB +: CTRL_W] have selects of their own, so the
// fields that the arbiter decides on do not wait for the buffering of the wide data select.
module nk_egress_half_q #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned CTRL_LSB = 0,
    parameter int unsigned CTRL_W = 0,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] push,
    input logic [1:0][WIDTH-1:0] push_data,
    input logic [1:0] pop_count,
    output logic [3:0] head_valid,
    output logic [3:0][WIDTH-1:0] head_data,
    output logic [2:0] held,
    output logic bypass_only,
    output logic held_with_push_below_six,
    output logic empty
);

  localparam int unsigned SLOTS = 6;
  localparam int unsigned BANK_DEPTH = DEPTH / 2;

  // pushes packed in order, lane 0 first
  logic [1:0] push_count;
  logic [1:0][WIDTH-1:0] packed_data;

  assign push_count = 2'(push[0]) + 2'(push[1]);
  assign packed_data[0] = push[0] ? push_data[0] : push_data[1];
  assign packed_data[1] = push_data[1];

  logic [ADDR_W:0] wr_ptr;
  logic [ADDR_W:0] fetch_ptr;
  logic [ADDR_W:0] bank_count;
  logic [1:0] in_flight;
  logic flight_odd;
  logic [2:0] slot_count;
  logic [2:0] ahead;
  logic [2:0] slot_wr;
  logic [SLOTS-1:0][WIDTH-1:0] slot;

  // bypass what fits, the rest goes to the banks
  logic [2:0] free_slots;
  logic [1:0] bypass_count;
  logic [1:0] bank_write_count;
  logic [1:0] read_count;

  assign free_slots = 3'(SLOTS) - slot_count - 3'(in_flight);

  always_comb begin
    if (bank_count != '0 || in_flight != '0) begin
      bypass_count = '0;
    end else if (free_slots >= 3'(push_count)) begin
      bypass_count = push_count;
    end else begin
      bypass_count = free_slots[1:0];
    end
    bank_write_count = push_count - bypass_count;
    if (bank_count >= (ADDR_W + 1)'(2) && free_slots >= 3'd2) begin
      read_count = 2'd2;
    end else if (bank_count != '0 && free_slots != '0) begin
      read_count = 2'd1;
    end else begin
      read_count = '0;
    end
  end

  // bank writes, the first at wr_ptr
  logic [1:0] bank_wr_en;
  logic [1:0][ADDR_W-2:0] bank_wr_addr;
  logic [1:0][WIDTH-1:0] bank_wr_data;
  logic [ADDR_W-1:0] wr_next;
  logic [1:0][WIDTH-1:0] bank_source;

  assign wr_next = wr_ptr[ADDR_W-1:0] + 1'b1;
  // the halves that go to the banks are the last bank_write_count of the push
  assign bank_source[0] = (bypass_count == 2'd1) ? packed_data[1] : packed_data[0];
  assign bank_source[1] = packed_data[1];

  always_comb begin
    bank_wr_en   = '0;
    bank_wr_addr = '0;
    bank_wr_data = '0;
    if (bank_write_count != '0) begin
      bank_wr_en[wr_ptr[0]]   = 1'b1;
      bank_wr_addr[wr_ptr[0]] = wr_ptr[ADDR_W-1:1];
      bank_wr_data[wr_ptr[0]] = bank_source[0];
    end
    if (bank_write_count == 2'd2) begin
      bank_wr_en[wr_next[0]]   = 1'b1;
      bank_wr_addr[wr_next[0]] = wr_next[ADDR_W-1:1];
      bank_wr_data[wr_next[0]] = bank_source[1];
    end
  end

  // bank reads, the first at fetch_ptr
  logic [1:0] bank_rd_en;
  logic [1:0][ADDR_W-2:0] bank_rd_addr;
  logic [1:0][WIDTH-1:0] bank_rd_data;
  logic [ADDR_W-1:0] fetch_next;

  assign fetch_next = fetch_ptr[ADDR_W-1:0] + 1'b1;

  always_comb begin
    bank_rd_en = '0;
    bank_rd_addr[fetch_ptr[0]] = fetch_ptr[ADDR_W-1:1];
    bank_rd_addr[fetch_next[0]] = fetch_next[ADDR_W-1:1];
    if (read_count != '0) bank_rd_en[fetch_ptr[0]] = 1'b1;
    if (read_count == 2'd2) bank_rd_en[fetch_next[0]] = 1'b1;
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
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

  // The bank count is kept in a register of its own and the pointers step by precomputed
  // sums, because a count taken as the pointers' difference put a subtraction, the read
  // decision and an addition in one path.
  logic [ADDR_W:0] wr_plus_two;
  logic [ADDR_W:0] fetch_plus_two;

  assign wr_plus_two = wr_ptr + (ADDR_W + 1)'(2);
  assign fetch_plus_two = fetch_ptr + (ADDR_W + 1)'(2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      fetch_ptr <= '0;
      bank_count <= '0;
      in_flight <= '0;
      flight_odd <= 1'b0;
    end else begin
      case (bank_write_count)
        2'd1: wr_ptr <= wr_ptr + 1'b1;
        2'd2: wr_ptr <= wr_plus_two;
        default: ;
      endcase
      case (read_count)
        2'd1: fetch_ptr <= fetch_ptr + 1'b1;
        2'd2: fetch_ptr <= fetch_plus_two;
        default: ;
      endcase
      bank_count <= bank_count + (ADDR_W + 1)'(bank_write_count) - (ADDR_W + 1)'(read_count);
      in_flight  <= read_count;
      flight_odd <= fetch_ptr[0];
    end
  end

  // output buffer, a ring of six entries filled from the banks or the bypass
  logic [1:0] fill_count;
  logic [1:0][WIDTH-1:0] fill_data;

  function automatic logic [2:0] ring_add(input logic [2:0] index, input logic [1:0] step);
    logic [3:0] sum;
    sum = 4'(index) + 4'(step);
    return (sum >= 4'(SLOTS)) ? 3'(sum - 4'(SLOTS)) : sum[2:0];
  endfunction

  assign fill_count   = (in_flight != '0) ? in_flight : bypass_count;
  assign fill_data[0] = (in_flight != '0) ? bank_rd_data[flight_odd] : packed_data[0];
  assign fill_data[1] = (in_flight != '0) ? bank_rd_data[!flight_odd] : packed_data[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_count <= '0;
      ahead <= '0;
      slot_wr <= '0;
    end else begin
      slot_count <= slot_count + 3'(fill_count) - 3'(pop_count);
      ahead <= slot_count + 3'(fill_count) + 3'(read_count) - 3'(pop_count);
      slot_wr <= ring_add(slot_wr, fill_count);
    end
  end

  logic [2:0] slot_wr_next;

  assign slot_wr_next = ring_add(slot_wr, 2'd1);

  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (fill_count != '0 && slot_wr == 3'(i)) slot[i] <= fill_data[0];
      if (fill_count == 2'd2 && slot_wr_next == 3'(i)) slot[i] <= fill_data[1];
    end
  end

  // head selects, entry h of the head at bit (read index + h) mod 6
  function automatic logic [SLOTS-1:0] ring_rotate(input logic [SLOTS-1:0] sel,
                                                   input int unsigned step);
    return (step == 0) ? sel : SLOTS'((sel << step) | (sel >> (SLOTS - step)));
  endfunction

  function automatic logic [WIDTH-1:0] ctrl_mask();
    logic [WIDTH-1:0] mask;
    mask = '0;
    for (int b = 0; b < int'(CTRL_W); b++) mask[int'(CTRL_LSB)+b] = 1'b1;
    return mask;
  endfunction

  localparam logic [WIDTH-1:0] CTRL_BITS = ctrl_mask();

  logic [3:0][SLOTS-1:0] data_sel;
  logic [3:0][SLOTS-1:0] ctrl_sel;

  always_ff @(posedge clk) begin
    for (int h = 0; h < 4; h++) begin
      if (!rst_n) begin
        data_sel[h] <= SLOTS'(1) << h;
        ctrl_sel[h] <= SLOTS'(1) << h;
      end else begin
        data_sel[h] <= ring_rotate(data_sel[h], 32'(pop_count));
        ctrl_sel[h] <= ring_rotate(ctrl_sel[h], 32'(pop_count));
      end
    end
  end

  // the first four entries, for the arbiter's look at whole TLPs
  always_comb begin
    for (int h = 0; h < 4; h++) begin
      for (int b = 0; b < WIDTH; b++) begin
        logic [SLOTS-1:0] sel;
        sel = CTRL_BITS[b] ? ctrl_sel[h] : data_sel[h];
        head_data[h][b] = 1'b0;
        for (int i = 0; i < SLOTS; i++) head_data[h][b] |= sel[i] && slot[i][b];
      end
      head_valid[h] = slot_count > 3'(h);
    end
  end

  // Halves read from the banks in the last cycle count as held, because they are at the head
  // in the next cycle. While four or more are counted the reads keep two halves a cycle
  // coming, so the start test can pass TLPs out of the banks back to back.
  assign held = ahead;
  logic bank_idle;

  assign bank_idle = bank_count == '0 && in_flight == '0;

  // no half in the banks, on its way out of them, or going into them in this cycle
  assign bypass_only = bank_idle && bank_write_count == '0;
  assign held_with_push_below_six = slot_count + 3'(push_count) < 3'(SLOTS);
  assign empty = bank_idle && slot_count == '0;

endmodule
