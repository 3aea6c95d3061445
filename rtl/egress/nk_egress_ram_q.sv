// Queue in a 1R1W RAM with a three-entry output buffer. An entry pushed into an empty queue
// goes straight to the output buffer, so it is at the head in the next cycle. Otherwise the
// RAM is read ahead, so the head can be popped in every cycle. An entry is read from the RAM
// only in a cycle after it was written, so the RAM never sees a read of the address it is
// writing. The pop comes late in the cycle from the arbiter, so nothing but the buffer's
// read pointer and count depends on it; the third entry is what makes that possible without
// a gap when a waiting TLP starts while its tail still arrives. A push that goes into the
// RAM (stored) reaches the head three cycles later at the earliest, and one that goes
// straight into the buffer in the next cycle.
module nk_egress_ram_q #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [WIDTH-1:0] push_data,
    input logic pop,
    output logic head_valid,
    output logic [WIDTH-1:0] head_data,
    output logic empty,
    output logic stored
);

  localparam int unsigned SLOTS = 3;

  logic [ADDR_W:0] wr_ptr;
  logic [ADDR_W:0] fetch_ptr;
  logic [ADDR_W:0] ram_count;
  logic in_flight;
  logic [WIDTH-1:0] ram_rd_data;

  logic [SLOTS-1:0][WIDTH-1:0] slot;
  logic [1:0] slot_count;
  logic [1:0] slot_wr;
  logic [1:0] slot_rd;
  logic room;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic fill;

  function automatic logic [1:0] next_slot(input logic [1:0] index);
    return (index == 2'(SLOTS - 1)) ? 2'd0 : index + 2'd1;
  endfunction

  assign ram_count = wr_ptr - fetch_ptr;

  // room for one more entry even if nothing is popped
  assign room = slot_count + 2'(in_flight) < 2'(SLOTS);

  // an empty queue hands the push to the output buffer
  assign bypass = push && ram_count == '0 && !in_flight && room;
  assign ram_write = push && !bypass;
  assign stored = ram_write;

  // read ahead while the buffer will have room when the data lands
  assign ram_read = ram_count != '0 && room;

  nk_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .wr_en(ram_write),
      .wr_addr(wr_ptr[ADDR_W-1:0]),
      .wr_data(push_data),
      .rd_en(ram_read),
      .rd_addr(fetch_ptr[ADDR_W-1:0]),
      .rd_data(ram_rd_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      fetch_ptr <= '0;
      in_flight <= 1'b0;
    end else begin
      if (ram_write) wr_ptr <= wr_ptr + 1'b1;
      if (ram_read) fetch_ptr <= fetch_ptr + 1'b1;
      in_flight <= ram_read;
    end
  end

  // output buffer, a ring of three entries
  assign fill = in_flight || bypass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_count <= '0;
      slot_wr <= '0;
      slot_rd <= '0;
    end else begin
      slot_count <= slot_count + 2'(fill) - 2'(pop);
      if (fill) slot_wr <= next_slot(slot_wr);
      if (pop) slot_rd <= next_slot(slot_rd);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (fill && slot_wr == 2'(i)) slot[i] <= in_flight ? ram_rd_data : push_data;
    end
  end

  assign head_valid = slot_count != '0;
  assign empty = ram_count == '0 && !in_flight && slot_count == '0;
  assign head_data = (slot_rd == 2'd2) ? slot[2] : (slot_rd == 2'd1) ? slot[1] : slot[0];

endmodule
