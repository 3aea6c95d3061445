// Nikko-NTB shared types, widths and constants
package nk_pkg;

  // beat format
  localparam int unsigned DATA_W = 512;
  localparam int unsigned HDR_W = 128;
  localparam int unsigned BEAT_DW = 16;
  localparam int unsigned DW_CNT_W = 5;
  localparam int unsigned FIRST_BEAT_BYTES = 48;
  localparam int unsigned BEAT_BYTES = 64;
  localparam int unsigned HDR_SLOT_DW = 4;

  // The x16 build carries two halves per beat, each laid out like an x8 beat. Every unit
  // takes LANES (1 or 2), and credits and queues below are per lane: the x16 build holds
  // LANES times as many.
  localparam int unsigned MAX_LANES = 2;

  // sides, named by port
  localparam int unsigned NUM_SIDES = 2;
  typedef enum logic {
    SIDE_H = 1'b0,
    SIDE_C = 1'b1
  } side_e;

  // flow control, as in the PCIe credit fields
  localparam int unsigned CR_HDR_W = 8;
  localparam int unsigned CR_DATA_W = 12;
  localparam int unsigned CR_DATA_BYTES = 16;

  // credits the bridge advertises for its own ingress buffers, per lane
  localparam int unsigned RX_P_HDR_CREDITS = 32;
  localparam int unsigned RX_P_DATA_CREDITS = 256;
  localparam int unsigned RX_NP_HDR_CREDITS = 32;
  localparam int unsigned RX_NP_DATA_CREDITS = 16;
  localparam int unsigned RX_CPL_HDR_CREDITS = 32;
  localparam int unsigned RX_CPL_DATA_CREDITS = 256;

  // queue sizes, per lane; a queue of halves in the x16 build has one bank per lane
  localparam int unsigned FP_BEATS = 128;
  localparam int unsigned FC_BEATS = 128;
  localparam int unsigned LP_BEATS = 128;
  localparam int unsigned NP_ENTRIES = RX_NP_HDR_CREDITS;
  localparam int unsigned LOCAL_REQ_ENTRIES = RX_NP_HDR_CREDITS;
  localparam int unsigned STAMP_W = 8;

  // translation
  localparam int unsigned NUM_WIN = 8;
  localparam int unsigned WIN_IDX_W = 3;
  localparam int unsigned NUM_SEG = 32;
  localparam int unsigned SEG_IDX_W = 5;
  localparam int unsigned NUM_RID = 32;
  localparam int unsigned RID_IDX_W = 5;
  localparam int unsigned NUM_PASID = 32;
  localparam int unsigned PASID_IDX_W = 5;
  localparam int unsigned PASID_W = 20;
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned REGION_SHIFT = 21;
  localparam int unsigned ADDR_W = 64;

  // non-posted tracker
  localparam int unsigned NUM_TAGS = 256;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned PCIE_TAG_W = 10;

  // guests of the dirty-page tracker; the tracker's GUESTS parameter is at most MAX_GUESTS
  localparam int unsigned MAX_GUESTS = 8;
  localparam int unsigned GUEST_W = 3;

  // dirty-page tracker; region key is the window and the translated region number
  localparam int unsigned REGION_W = ADDR_W - REGION_SHIFT;
  localparam int unsigned KEY_W = WIN_IDX_W + REGION_W;
  // the bin map's key adds the guest: {guest, window, region}
  localparam int unsigned TRK_KEY_W = GUEST_W + KEY_W;
  localparam int unsigned PAGE_IDX_W = REGION_SHIFT - PAGE_SHIFT;
  localparam int unsigned NUM_BINS = 256;
  localparam int unsigned NUM_SUBTABLES = 4;
  localparam int unsigned SUBTABLE_DEPTH = 128;
  localparam int unsigned STASH_ENTRIES = 8;
  localparam int unsigned BITMAP_WORDS = 8;
  localparam int unsigned DESC_FIFO_DEPTH = RX_P_HDR_CREDITS;
  localparam int unsigned EPOCH_W = 32;
  localparam int unsigned TIME_W = 64;

  // register BAR
  localparam int unsigned REG_BAR_BYTES = 65536;
  localparam int unsigned REG_ADDR_W = 16;
  localparam int unsigned CSR_QW_ADDR_W = REG_ADDR_W - 3;

  // register BAR blocks, byte offsets; each owner decodes the full offset
  localparam logic [REG_ADDR_W-1:0] RB_GLOBAL = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] RB_COUNTERS = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] RB_XLAT_H = 16'h0400;
  localparam logic [REG_ADDR_W-1:0] RB_XLAT_C = 16'h0800;
  localparam logic [REG_ADDR_W-1:0] RB_NPT_H = 16'h0C00;
  localparam logic [REG_ADDR_W-1:0] RB_NPT_C = 16'h0D00;
  localparam logic [REG_ADDR_W-1:0] RB_ERR = 16'h1000;
  localparam logic [REG_ADDR_W-1:0] RB_TRACKER = 16'h2000;
  localparam logic [REG_ADDR_W-1:0] RB_DOORBELL = 16'h3000;
  localparam logic [REG_ADDR_W-1:0] RB_MSIX_TABLE = 16'h4000;
  localparam logic [REG_ADDR_W-1:0] RB_MSIX_PBA = 16'h4800;
  localparam logic [REG_ADDR_W-1:0] RB_MSIX_VECMAP = 16'h4900;
  localparam int unsigned RB_XLAT_BYTES = 1024;
  localparam int unsigned RB_BLOCK_BYTES = 256;

  // MSI-X
  localparam int unsigned NUM_VEC = 32;
  localparam int unsigned VEC_W = 5;
  localparam int unsigned NUM_DOORBELL = 32;
  localparam int unsigned NUM_SPAD = 8;

  // TLP fmt and type, header dword 0 bits [31:24]
  localparam logic [7:0] FT_MRD32 = 8'h00;
  localparam logic [7:0] FT_MRD64 = 8'h20;
  localparam logic [7:0] FT_MRDLK32 = 8'h01;
  localparam logic [7:0] FT_MRDLK64 = 8'h21;
  localparam logic [7:0] FT_MWR32 = 8'h40;
  localparam logic [7:0] FT_MWR64 = 8'h60;
  localparam logic [7:0] FT_IORD = 8'h02;
  localparam logic [7:0] FT_IOWR = 8'h42;
  localparam logic [7:0] FT_CFGRD0 = 8'h04;
  localparam logic [7:0] FT_CFGWR0 = 8'h44;
  localparam logic [7:0] FT_CFGRD1 = 8'h05;
  localparam logic [7:0] FT_CFGWR1 = 8'h45;
  localparam logic [7:0] FT_CPL = 8'h0A;
  localparam logic [7:0] FT_CPLD = 8'h4A;
  localparam logic [7:0] FT_CPLLK = 8'h0B;
  localparam logic [7:0] FT_CPLDLK = 8'h4B;
  localparam logic [7:0] FT_FETCHADD32 = 8'h4C;
  localparam logic [7:0] FT_FETCHADD64 = 8'h6C;
  localparam logic [7:0] FT_SWAP32 = 8'h4D;
  localparam logic [7:0] FT_SWAP64 = 8'h6D;
  localparam logic [7:0] FT_CAS32 = 8'h4E;
  localparam logic [7:0] FT_CAS64 = 8'h6E;
  localparam logic [4:0] TYPE_MSG_PREFIX = 5'b10000;

  // End-End TLP prefix carried beside the header; only the PASID prefix is supported
  localparam logic [7:0] PFX_PASID = 8'h91;
  localparam int unsigned PFX_W = 32;

  // PASID prefix state kept with a queued TLP; present tells an untagged TLP from PASID 0
  typedef struct packed {
    logic present;
    logic priv;
    logic exe;
    logic [PASID_W-1:0] pasid;
  } pfx_t;

  // prefix dword [31:24] 0x91, [23] privileged mode requested, [22] execute requested,
  // [19:0] PASID; the present bit and the fixed fields are the caller's
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PFX_W-1:0] pfx_dword(input pfx_t pfx);
    return {PFX_PASID, pfx.priv, pfx.exe, 2'b00, pfx.pasid};
  endfunction

  function automatic pfx_t pfx_decode(input logic valid, input logic [PFX_W-1:0] dword);
    return '{present: valid, priv: dword[23], exe: dword[22], pasid: dword[PASID_W-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // completion status
  localparam logic [2:0] CPL_SC = 3'b000;
  localparam logic [2:0] CPL_UR = 3'b001;
  localparam logic [2:0] CPL_CRS = 3'b010;
  localparam logic [2:0] CPL_CA = 3'b100;

  // what the bridge does with a TLP, fixed at RX framing
  typedef enum logic [2:0] {
    TK_MWR = 3'd0,
    TK_MRD = 3'd1,
    TK_CPL = 3'd2,
    TK_MSG = 3'd3,
    TK_NP_UNSUP = 3'd4,
    TK_CPL_UNSUP = 3'd5,
    TK_MALFORMED = 3'd6
  } tlp_kind_e;

  // decoded header, valid on the first beat
  typedef struct packed {
    tlp_kind_e kind;
    logic [7:0] fmt_type;
    logic is_4dw;
    logic has_data;
    logic [2:0] tc;
    logic [2:0] attr;
    logic th;
    logic td;
    logic ep;
    logic [9:0] length;
    logic [15:0] req_id;
    logic [PCIE_TAG_W-1:0] tag;
    logic [3:0] last_be;
    logic [3:0] first_be;
    logic [ADDR_W-1:0] addr;
    logic [15:0] cpl_id;
    logic [2:0] cpl_status;
    logic bcm;
    logic [11:0] byte_count;
    logic [6:0] lower_addr;
  } tlp_hdr_t;

  // error types, one status bit, mask bit and counter each
  typedef enum logic [4:0] {
    ERR_UR_WIN_MISS = 5'd0,
    ERR_UR_RID = 5'd1,
    ERR_MALFORMED = 5'd2,
    ERR_POISONED_P = 5'd3,
    ERR_POISONED_CPL = 5'd4,
    ERR_UNSUP_TYPE = 5'd5,
    ERR_REG_ACCESS = 5'd6,
    ERR_CPL_STATUS = 5'd7,
    ERR_CPL_UNEXPECTED = 5'd8,
    ERR_CPL_LATE = 5'd9,
    ERR_CPL_TIMEOUT = 5'd10,
    ERR_OVERSIZE = 5'd11,
    ERR_CONTAINED_DROP = 5'd12,
    ERR_BME_DROP = 5'd13,
    ERR_CFG_MISMATCH = 5'd14,
    ERR_LINK_DOWN = 5'd15,
    ERR_CPL_MISMATCH = 5'd16,
    ERR_UR_PASID = 5'd17,
    ERR_UR_PREFIX = 5'd18
  } err_type_e;
  localparam int unsigned NUM_ERR_TYPES = 19;

  typedef enum logic [1:0] {
    SEV_NONE = 2'd0,
    SEV_COR = 2'd1,
    SEV_NONFATAL = 2'd2,
    SEV_FATAL = 2'd3
  } err_sev_e;

  // one error report; side is the port the TLP arrived on, pfx its prefix if it had one
  typedef struct packed {
    logic valid;
    err_type_e etype;
    side_e side;
    logic [HDR_W-1:0] hdr;
    logic pfx_valid;
    logic [PFX_W-1:0] pfx;
  } err_event_t;

  // Error sources into nk_err, in first-error order. NPT_IN is the tracker of requests
  // leaving H TX and NPT_OUT the one of requests leaving C TX, each with its timeouts apart.
  localparam int unsigned ERR_SRC_RX_H = 0;
  localparam int unsigned ERR_SRC_RX_C = 1;
  localparam int unsigned ERR_SRC_XLAT_H = 2;
  localparam int unsigned ERR_SRC_XLAT_C = 3;
  localparam int unsigned ERR_SRC_NPT_IN = 4;
  localparam int unsigned ERR_SRC_NPT_IN_TMO = 5;
  localparam int unsigned ERR_SRC_NPT_OUT = 6;
  localparam int unsigned ERR_SRC_NPT_OUT_TMO = 7;
  localparam int unsigned ERR_SRC_REGS = 8;
  localparam int unsigned ERR_SRC_EGR_H = 9;
  localparam int unsigned ERR_SRC_EGR_C = 10;
  localparam int unsigned NUM_ERR_SRC = 11;

  // ingress credit releases, one count per type and cycle
  typedef struct packed {
    logic [1:0] p_hdr;
    logic [6:0] p_data;
    logic [1:0] np_hdr;
    logic [6:0] np_data;
    logic [1:0] cpl_hdr;
    logic [6:0] cpl_data;
  } cr_rel_t;

  localparam cr_rel_t CR_REL_NONE = '0;

  // counter events into the register block
  typedef struct packed {
    logic fwd_p;
    logic fwd_np;
    logic fwd_cpl;
    logic drop_p;
    logic drop_np;
    logic drop_cpl;
    logic msg;
    logic local_cpl;
  } cnt_event_t;

  // interrupt sources, each with its own programmable vector
  typedef enum logic [3:0] {
    IRQ_EPOCH = 4'd0,
    IRQ_OVERFLOW = 4'd1,
    IRQ_POOL_FULL = 4'd2,
    IRQ_CUT_OVERRUN = 4'd3,
    IRQ_ERROR = 4'd4,
    IRQ_CONTAIN = 4'd5,
    IRQ_EPOCH_G1 = 4'd6,
    IRQ_EPOCH_G2 = 4'd7,
    IRQ_EPOCH_G3 = 4'd8,
    IRQ_EPOCH_G4 = 4'd9,
    IRQ_EPOCH_G5 = 4'd10,
    IRQ_EPOCH_G6 = 4'd11,
    IRQ_EPOCH_G7 = 4'd12
  } irq_src_e;
  localparam int unsigned NUM_IRQ_SRC = 13;

  // per-side configuration sideband from the controller
  typedef struct packed {
    logic link_up;
    logic [15:0] bdf;
    logic [2:0] max_payload;
    logic [2:0] max_read_req;
    logic bus_master_en;
    logic mem_space_en;
    logic [ADDR_W-1:REG_ADDR_W] reg_bar_base;
    logic msix_en;
    logic msix_fn_mask;
  } cfg_side_t;

  // max payload and read request encodings to bytes
  function automatic logic [12:0] size_code_bytes(input logic [2:0] code);
    case (code)
      3'd0: return 13'd128;
      3'd1: return 13'd256;
      3'd2: return 13'd512;
      3'd3: return 13'd1024;
      3'd4: return 13'd2048;
      default: return 13'd4096;
    endcase
  endfunction

  // payload bytes of a Length field, 0 meaning 1024 dwords
  function automatic logic [12:0] length_bytes(input logic [9:0] length);
    return (length == 10'd0) ? 13'd4096 : {1'b0, length, 2'b00};
  endfunction

  // beats of a TLP with the given payload dwords
  function automatic logic [6:0] tlp_beats(input logic [10:0] payload_dw);
    logic [10:0] tail_dw;
    tail_dw = (payload_dw > 11'd12) ? payload_dw - 11'd12 : 11'd0;
    return 7'd1 + 7'((tail_dw + 11'd15) >> 4);
  endfunction

  // data credits of a payload
  function automatic logic [CR_DATA_W-1:0] data_credits(input logic [10:0] payload_dw);
    return CR_DATA_W'((payload_dw + 11'd3) >> 2);
  endfunction

endpackage
