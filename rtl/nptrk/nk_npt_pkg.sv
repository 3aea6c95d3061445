// Non-posted tracker entry layout and request arithmetic
package nk_npt_pkg;
  import nk_pkg::*;

  localparam int unsigned BC_W = 13;
  localparam int unsigned LA_W = 7;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned PRESCALE_W = 24;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned TMO_DEPTH = 3;
  localparam int unsigned CR_REL_DATA_MAX = 127;

  // register offsets in dwords from the block base
  localparam int unsigned REG_TMO_PRESCALE = 0;
  localparam int unsigned REG_TMO_LIMIT = 1;
  localparam int unsigned REG_LIVE = 2;
  localparam int unsigned REG_LATE_CNT = 3;
  localparam int unsigned REG_UNEXP_CNT = 4;
  localparam int unsigned REG_TMO_CNT = 5;
  localparam int unsigned REG_QWORDS = 3;

  localparam logic [PRESCALE_W-1:0] TMO_PRESCALE_RESET = 24'd53300;
  localparam logic [AGE_W-1:0] TMO_LIMIT_RESET = 8'd100;

  // everything the tracker keeps for one tag
  typedef struct packed {
    logic [15:0] xlat_rid;
    logic [15:0] orig_rid;
    logic [PCIE_TAG_W-1:0] orig_tag;
    logic [2:0] tc;
    logic [2:0] attr;
    logic [BC_W-1:0] byte_count;
    logic [LA_W-1:0] lower_addr;
  } npt_entry_t;

  // match copy, read by completion headers
  typedef struct packed {
    logic [15:0] xlat_rid;
    logic [15:0] orig_rid;
    logic [PCIE_TAG_W-1:0] orig_tag;
    logic [BC_W-1:0] byte_count;
    logic [LA_W-1:0] lower_addr;
  } match_word_t;

  // retire copy, read by expiries
  typedef struct packed {
    logic [15:0] orig_rid;
    logic [PCIE_TAG_W-1:0] orig_tag;
    logic [2:0] tc;
    logic [2:0] attr;
    logic [BC_W-1:0] byte_count;
    logic [LA_W-1:0] lower_addr;
  } retire_word_t;

  // Progress of a split read, written by completion updates into RAMs of its own. Until a
  // tag's first update, the byte count and lower address of its entry hold.
  typedef struct packed {
    logic [BC_W-1:0] byte_count;
    logic [LA_W-1:0] lower_addr;
  } progress_t;

  localparam int unsigned MATCH_W = $bits(match_word_t);
  localparam int unsigned RETIRE_W = $bits(retire_word_t);
  localparam int unsigned PROGRESS_W = $bits(progress_t);

  // Each copy keeps only the fields its reader needs.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic match_word_t to_match_word(input npt_entry_t entry);
    return
    '{
        xlat_rid: entry.xlat_rid,
        orig_rid: entry.orig_rid,
        orig_tag: entry.orig_tag,
        byte_count: entry.byte_count,
        lower_addr: entry.lower_addr
    }
    ;
  endfunction

  function automatic npt_entry_t from_match_word(input match_word_t word);
    return
    '{
        xlat_rid: word.xlat_rid,
        orig_rid: word.orig_rid,
        orig_tag: word.orig_tag,
        tc: '0,
        attr: '0,
        byte_count: word.byte_count,
        lower_addr: word.lower_addr
    }
    ;
  endfunction

  function automatic retire_word_t to_retire_word(input npt_entry_t entry);
    return
    '{
        orig_rid: entry.orig_rid,
        orig_tag: entry.orig_tag,
        tc: entry.tc,
        attr: entry.attr,
        byte_count: entry.byte_count,
        lower_addr: entry.lower_addr
    }
    ;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Byte count of a memory read from Length and byte enables. A one-dword read counts the
  // span of its first byte enables, and a zero-length read counts one byte.
  function automatic logic [BC_W-1:0] read_byte_count(
      input logic [9:0] length, input logic [3:0] first_be, input logic [3:0] last_be);
    logic [1:0] head_skip;
    logic [1:0] tail_skip;
    logic [BC_W-1:0] total;

    casez (first_be)
      4'b???1: head_skip = 2'd0;
      4'b??10: head_skip = 2'd1;
      4'b?100: head_skip = 2'd2;
      default: head_skip = 2'd3;
    endcase

    if (length == 10'd1) begin
      casez (first_be)
        4'b1???: tail_skip = 2'd0;
        4'b01??: tail_skip = 2'd1;
        4'b001?: tail_skip = 2'd2;
        default: tail_skip = 2'd3;
      endcase
    end else begin
      casez (last_be)
        4'b1???: tail_skip = 2'd0;
        4'b01??: tail_skip = 2'd1;
        4'b001?: tail_skip = 2'd2;
        default: tail_skip = 2'd3;
      endcase
    end

    total = length_bytes(length) - BC_W'(head_skip) - BC_W'(tail_skip);
    if (length == 10'd1 && first_be == 4'b0000) total = BC_W'(1);
    return total;
  endfunction

  // lower address of the first byte a read returns
  function automatic logic [LA_W-1:0] read_lower_addr(input logic [6:2] addr,
                                                      input logic [3:0] first_be);
    logic [1:0] low;
    casez (first_be)
      4'b0000: low = 2'd0;
      4'b???1: low = 2'd0;
      4'b??10: low = 2'd1;
      4'b?100: low = 2'd2;
      default: low = 2'd3;
    endcase
    return {addr, low};
  endfunction

endpackage
