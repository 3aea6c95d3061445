// Tag allocation. Free tags wait in a FIFO that is filled with every tag after reset, and
// the head is offered to the NP queue. A taken tag's entry is built from the request header
// two cycles later, when the tag goes live, and is written to the entry RAM in that cycle.
module nk_npt_alloc
  import nk_pkg::*;
  import nk_npt_pkg::*;
#(
    parameter  int unsigned TAGS  = 256,
    parameter  int unsigned LANES = 1,
    localparam int unsigned IDX_W = $clog2(TAGS)
) (
    input logic clk,
    input logic rst_n,

    // NP queue head
    output logic tag_avail,
    output logic [IDX_W-1:0] tag_offer,
    input logic tag_take,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the fields that the entry keeps are read
    input logic [HDR_W-1:0] tag_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [15:0] tag_orig_req_id,
    input logic [PCIE_TAG_W-1:0] tag_orig_tag,

    // freed tags, one released per lane and one out of quarantine
    input logic [LANES-1:0] release_valid,
    input logic [LANES-1:0][IDX_W-1:0] release_tag,
    input logic unquar_valid,
    input logic [IDX_W-1:0] unquar_tag,

    // a tag goes live with its entry, which is written to the entry RAM
    output logic alloc_valid,
    output logic [IDX_W-1:0] alloc_tag,
    output npt_entry_t alloc_entry
);

  // free list and its fill after reset
  logic init_active;
  logic [IDX_W-1:0] init_tag;
  logic free_push;
  logic [IDX_W-1:0] free_push_tag;
  logic free_empty;
  logic [IDX_W:0] free_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  logic free_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // request pipeline
  logic take_valid_q;
  logic [IDX_W-1:0] take_tag_q;
  logic [15:0] take_xlat_rid_q;
  logic [15:0] take_orig_rid_q;
  logic [PCIE_TAG_W-1:0] take_orig_tag_q;
  logic [2:0] take_tc_q;
  logic [2:0] take_attr_q;
  logic [9:0] take_length_q;
  logic [3:0] take_first_be_q;
  logic [3:0] take_last_be_q;
  logic [6:2] take_addr_q;
  npt_entry_t take_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_active <= 1'b1;
      init_tag <= '0;
    end else if (init_active) begin
      init_tag <= init_tag + 1'b1;
      if (init_tag == IDX_W'(TAGS - 1)) init_active <= 1'b0;
    end
  end

  if (TAGS != 2 ** IDX_W) begin : g_tags_check
    $error("TAGS must be a power of two");
  end

  // The free list takes a tag per lane and one more a cycle, so a quarantined tag is never
  // held back by a stream of releases. No tag is live while the list fills after reset.
  logic [IDX_W-1:0] free_store[TAGS];
  logic [IDX_W-1:0] free_wr_ptr;
  logic [IDX_W-1:0] free_rd_ptr;
  logic release_q;
  logic [IDX_W-1:0] release_tag_q;
  logic release_second_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker in the one-lane builds
  logic [IDX_W-1:0] release_second_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // A release is pushed a cycle later, to keep the match stage decision off the list's
  // write enables. Releases are packed to the front, so the first slot takes the lowest
  // lane's and the second slot a high half's that came with a low half's.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= release_valid != '0;
    end
  end

  always_ff @(posedge clk) begin
    release_tag_q <= release_valid[0] ? release_tag[0] : release_tag[LANES-1];
  end

  if (LANES > 1) begin : g_second_release
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        release_second_q <= 1'b0;
      end else begin
        release_second_q <= release_valid == '1;
      end
    end

    always_ff @(posedge clk) begin
      release_second_tag_q <= release_tag[LANES-1];
    end
  end else begin : g_one_release
    assign release_second_q = 1'b0;
    assign release_second_tag_q = '0;
  end

  assign free_push = init_active || release_q;
  assign free_push_tag = init_active ? init_tag : release_tag_q;
  assign free_empty = free_count == '0;
  assign free_full = free_count == (IDX_W + 1)'(TAGS);
  assign tag_offer = free_store[free_rd_ptr];

  // The take arrives late from the NP queue and the quarantine release late from the timeout
  // block, so the two only select between counts formed here.
  logic [IDX_W:0] free_count_kept;
  logic [IDX_W:0] free_count_up;
  logic [IDX_W:0] free_count_down;

  assign free_count_kept = free_count + (IDX_W + 1)'(free_push) + (IDX_W + 1)'(release_second_q);
  assign free_count_up   = free_count_kept + 1'b1;
  assign free_count_down = free_count_kept - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_wr_ptr <= '0;
      free_rd_ptr <= '0;
      free_count  <= '0;
    end else begin
      free_wr_ptr <= free_wr_ptr + IDX_W'(free_push) + IDX_W'(release_second_q) +
          IDX_W'(unquar_valid);
      free_rd_ptr <= tag_take ? free_rd_ptr + 1'b1 : free_rd_ptr;
      if (unquar_valid && !tag_take) begin
        free_count <= free_count_up;
      end else if (tag_take && !unquar_valid) begin
        free_count <= free_count_down;
      end else begin
        free_count <= free_count_kept;
      end
    end
  end

  if (LANES > 1) begin : g_store_two
    always_ff @(posedge clk) begin
      if (free_push) free_store[free_wr_ptr] <= free_push_tag;
      if (release_second_q) free_store[free_wr_ptr+1'b1] <= release_second_tag_q;
      if (unquar_valid) begin
        free_store[free_wr_ptr+IDX_W'(free_push)+IDX_W'(release_second_q)] <= unquar_tag;
      end
    end
  end else begin : g_store_one
    always_ff @(posedge clk) begin
      if (free_push) free_store[free_wr_ptr] <= free_push_tag;
      if (unquar_valid) free_store[free_wr_ptr+IDX_W'(free_push)] <= unquar_tag;
    end
  end

  assign tag_avail = !init_active && !free_empty;

  // request header to entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_valid_q <= 1'b0;
    end else begin
      take_valid_q <= tag_take;
    end
  end

  // Request header fields, dword 0 and 1, and the low address in dword 2 or 3. They are
  // captured in every cycle and read only after a take, which keeps the take off their enables.
  always_ff @(posedge clk) begin
    take_tag_q <= tag_offer;
    take_xlat_rid_q <= tag_hdr[63:48];
    take_orig_rid_q <= tag_orig_req_id;
    take_orig_tag_q <= tag_orig_tag;
    take_tc_q <= tag_hdr[22:20];
    take_attr_q <= {tag_hdr[18], tag_hdr[13:12]};
    take_length_q <= tag_hdr[9:0];
    take_first_be_q <= tag_hdr[35:32];
    take_last_be_q <= tag_hdr[39:36];
    take_addr_q <= tag_hdr[29] ? tag_hdr[102:98] : tag_hdr[70:66];
  end

  always_comb begin
    take_entry.xlat_rid = take_xlat_rid_q;
    take_entry.orig_rid = take_orig_rid_q;
    take_entry.orig_tag = take_orig_tag_q;
    take_entry.tc = take_tc_q;
    take_entry.attr = take_attr_q;
    take_entry.byte_count = read_byte_count(take_length_q, take_first_be_q, take_last_be_q);
    take_entry.lower_addr = read_lower_addr(take_addr_q, take_first_be_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid <= 1'b0;
    end else begin
      alloc_valid <= take_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid_q) begin
      alloc_tag   <= take_tag_q;
      alloc_entry <= take_entry;
    end
  end

endmodule
