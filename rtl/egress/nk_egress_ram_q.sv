// Queue in a 1R1W RAM with a two-entry output buffer. An entry pushed into an empty queue
// goes straight to the output buffer, so it is at the head in the next cycle. Otherwise the
// RAM is read ahead of the pops, so the head can be popped in every cycle. An entry is read
// from the RAM only in a cycle after it was written, so the RAM never sees a read of the
// address it is writing.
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
    output logic [WIDTH-1:0] head_data
);

  logic [ADDR_W:0] wr_ptr;
  logic [ADDR_W:0] fetch_ptr;
  logic [ADDR_W:0] ram_count;
  logic in_flight;
  logic [WIDTH-1:0] ram_rd_data;

  logic skid_valid;
  logic [WIDTH-1:0] skid_data;

  logic [1:0] buf_count;
  logic [1:0] buf_after_pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic fill;
  logic [WIDTH-1:0] fill_data;

  assign ram_count = wr_ptr - fetch_ptr;
  assign buf_count = 2'(head_valid) + 2'(skid_valid);
  assign buf_after_pop = buf_count + 2'(in_flight) - 2'(pop);

  // an empty queue hands the push to the output buffer
  assign bypass = push && ram_count == '0 && !in_flight && buf_after_pop < 2'd2;
  assign ram_write = push && !bypass;

  // read ahead while the buffer will have room when the data lands
  assign ram_read = ram_count != '0 && buf_after_pop < 2'd2;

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

  // output buffer: pop first, then fill the first free place
  assign fill = in_flight || bypass;
  assign fill_data = in_flight ? ram_rd_data : push_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (pop) begin
        head_valid <= skid_valid || fill;
        skid_valid <= skid_valid && fill;
      end else begin
        head_valid <= head_valid || fill;
        skid_valid <= skid_valid || (head_valid && fill);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      if (skid_valid) head_data <= skid_data;
      else if (fill) head_data <= fill_data;
      if (skid_valid && fill) skid_data <= fill_data;
    end else begin
      if (!head_valid && fill) head_data <= fill_data;
      if (head_valid && !skid_valid && fill) skid_data <= fill_data;
    end
  end

endmodule
