// Register BAR offsets and fields, as the register reference gives them

localparam bit [15:0] R_ID = 16'h0000;
localparam bit [31:0] ID_VALUE = 32'h4E4B_0102;
localparam bit [15:0] R_BUILD = 16'h0004;
localparam bit [15:0] R_STATUS = 16'h0008;

localparam bit [15:0] R_CNT_H = 16'h0100;
localparam bit [15:0] R_CNT_C = 16'h0140;
localparam int CNT_FWD_P = 0;
localparam int CNT_FWD_NP = 1;
localparam int CNT_FWD_CPL = 2;
localparam int CNT_DROP_P = 3;
localparam int CNT_DROP_NP = 4;
localparam int CNT_DROP_CPL = 5;
localparam int CNT_MSG = 6;
localparam int CNT_LOCAL_CPL = 7;
localparam int NUM_CNT = 8;

localparam bit [15:0] R_CDROP_H = 16'h0180;
localparam bit [15:0] R_CDROP_C = 16'h0188;
localparam int CDROP_LOG = 0;
localparam int CDROP_MSIX = 1;

localparam bit [15:0] R_XLAT_H = 16'h0400;
localparam bit [15:0] R_XLAT_C = 16'h0800;
localparam bit [15:0] W_BASE_LO = 16'h00;
localparam bit [15:0] W_BASE_HI = 16'h04;
localparam bit [15:0] W_LIMIT_LO = 16'h08;
localparam bit [15:0] W_LIMIT_HI = 16'h0C;
localparam bit [15:0] W_XLAT_LO = 16'h10;
localparam bit [15:0] W_XLAT_HI = 16'h14;
localparam bit [15:0] W_CTRL = 16'h18;
localparam bit [15:0] W_WSTATUS = 16'h1C;
localparam bit [31:0] CTRL_ENABLE = 32'h1;
localparam bit [31:0] CTRL_TRACKED = 32'h2;
localparam bit [31:0] CTRL_SEGMENTED = 32'h4;
localparam int SEG_SHIFT_MIN = 12;
localparam int SEG_SHIFT_MAX = 40;
localparam bit [15:0] X_SEG = 16'h100;
localparam bit [15:0] X_RID = 16'h200;
localparam bit [15:0] X_RID_VALID = 16'h280;
localparam bit [15:0] X_XCTRL = 16'h284;
localparam bit [15:0] X_PASID_VALID = 16'h288;
localparam bit [31:0] XCTRL_RID = 32'h1;
localparam bit [31:0] XCTRL_PASID = 32'h2;
localparam int CTRL_GUEST_SHIFT = 16;
localparam bit [31:0] CTRL_GUEST = 32'h0007_0000;

localparam bit [15:0] R_PASID_H = 16'h5000;
localparam bit [15:0] R_PASID_C = 16'h5200;
localparam bit [15:0] P_SRC = 16'h0;
localparam bit [15:0] P_RID = 16'h4;
localparam bit [15:0] P_XLAT = 16'h8;
localparam int PASID_GUEST_SHIFT = 24;

localparam bit [15:0] R_NPT_H = 16'h0C00;
localparam bit [15:0] R_NPT_C = 16'h0D00;
localparam bit [15:0] N_PRESCALE = 16'h00;
localparam bit [15:0] N_LIMIT = 16'h04;
localparam bit [15:0] N_LIVE = 16'h08;
localparam bit [15:0] N_LATE_CNT = 16'h0C;
localparam bit [15:0] N_UNEXP_CNT = 16'h10;
localparam bit [15:0] N_TMO_CNT = 16'h14;

localparam bit [15:0] R_ERR_STATUS = 16'h1000;
localparam bit [15:0] R_ERR_MASK = 16'h1004;
localparam bit [15:0] R_ERR_FIRST_INFO = 16'h1010;
localparam bit [15:0] R_ERR_FIRST_HDR = 16'h1020;
localparam bit [15:0] R_ERR_FIRST_PFX = 16'h1030;
localparam bit [31:0] FIRST_INFO_PFX = 32'h0000_0200;
localparam bit [15:0] R_ERR_CNT = 16'h1040;
localparam bit [15:0] R_ERR_CONTAIN = 16'h10C0;
localparam bit [31:0] ERR_TYPES_MASK = 32'h0007_FFFF;

localparam bit [15:0] R_TRK_CTRL = 16'h2000;
localparam bit [15:0] R_TRK_STATUS = 16'h2004;
localparam bit [15:0] R_RING_BASE_LO = 16'h2008;
localparam bit [15:0] R_RING_BASE_HI = 16'h200C;
localparam bit [15:0] R_RING_SIZE = 16'h2010;
localparam bit [15:0] R_RING_CONS = 16'h2014;
localparam bit [15:0] R_RING_PROD = 16'h2018;
localparam bit [15:0] R_CREC_ADDR_LO = 16'h2020;
localparam bit [15:0] R_CREC_ADDR_HI = 16'h2024;
localparam bit [15:0] R_PIDX_ADDR_LO = 16'h2028;
localparam bit [15:0] R_PIDX_ADDR_HI = 16'h202C;
localparam bit [15:0] R_CUT = 16'h2030;
localparam bit [15:0] R_EPOCH = 16'h2034;
localparam bit [15:0] R_TIMER_LO = 16'h2038;
localparam bit [15:0] R_TIMER_HI = 16'h203C;
localparam bit [15:0] R_TIMER_LOAD_LO = 16'h2040;
localparam bit [15:0] R_TIMER_LOAD_HI = 16'h2044;
localparam bit [15:0] R_CMP_LO = 16'h2048;
localparam bit [15:0] R_CMP_HI = 16'h204C;
localparam bit [15:0] R_TIMER_CTRL = 16'h2050;
localparam bit [15:0] R_CUT_PERIOD = 16'h2054;
localparam bit [15:0] R_STALL_LIMIT = 16'h2058;
localparam bit [15:0] R_TRK_OVF = 16'h205C;
localparam bit [15:0] R_RECORDS_CNT = 16'h2060;
localparam bit [15:0] R_EPOCHS_CNT = 16'h2064;
localparam bit [15:0] R_POOLFULL_CNT = 16'h2068;
localparam bit [15:0] R_DISCARD_CNT = 16'h206C;
localparam bit [15:0] R_TRK_LAST = 16'h206C;

// guest g's bank at R_TRK_CTRL + g * TRK_BANK_STRIDE, then the guest set registers
localparam int unsigned TRK_GUESTS = 8;
localparam int unsigned TRK_BANK_STRIDE = 16'h100;
localparam bit [15:0] R_GUEST_EN = 16'h2800;
localparam bit [15:0] R_GUEST_CUT = 16'h2804;
localparam bit [15:0] R_TIMER_GUESTS = 16'h2808;
localparam bit [15:0] R_GUEST_OVF = 16'h280C;
localparam bit [15:0] R_GUEST_OVERRUN = 16'h2810;
localparam bit [15:0] R_GUEST_DRAINING = 16'h2814;
localparam bit [15:0] R_TRK_SET_LAST = 16'h28FF;

localparam bit [15:0] R_DB_STATUS = 16'h3000;
localparam bit [15:0] R_DB_MASK = 16'h3004;
localparam bit [15:0] R_DB_RING = 16'h3008;
localparam bit [15:0] R_SPAD_OWN = 16'h3020;
localparam bit [15:0] R_SPAD_PEER = 16'h3040;

localparam bit [15:0] R_MSIX_TABLE = 16'h4000;
localparam bit [15:0] R_MSIX_PBA = 16'h4800;
localparam bit [15:0] R_MSIX_SRC_VEC = 16'h4900;
localparam bit [15:0] R_MSIX_DB_VEC = 16'h4980;

// interrupt sources: the six of release 1.0, then epoch complete of guests 1 to 7
localparam int IRQ_SOURCES_1_0 = 6;
localparam int IRQ_EPOCH_GUEST1 = 6;
localparam int IRQ_SOURCES = 13;

localparam int unsigned SLOT_BYTES = 16;
localparam int unsigned FULL_RECORD_SLOTS = 5;
localparam int unsigned CREC_BYTES = 32;

// a register of guest g's tracker bank
function automatic bit [15:0] trk_reg(int unsigned guest, bit [15:0] offset);
  return offset + 16'(guest * TRK_BANK_STRIDE);
endfunction

function automatic int epoch_source(int unsigned guest);
  return (guest == 0) ? int'(IRQ_EPOCH) : IRQ_EPOCH_GUEST1 + int'(guest) - 1;
endfunction

function automatic bit [15:0] xlat_block(side_e side);
  return (side == SIDE_H) ? R_XLAT_H : R_XLAT_C;
endfunction

function automatic bit [15:0] window_reg(side_e side, int window, bit [15:0] field);
  return xlat_block(side) + 16'(32 * window) + field;
endfunction

function automatic bit [15:0] seg_reg(side_e side, int index);
  return xlat_block(side) + X_SEG + 16'(8 * index);
endfunction

function automatic bit [15:0] rid_reg(side_e side, int index);
  return xlat_block(side) + X_RID + 16'(4 * index);
endfunction

// PASID table entry of a side; field is P_SRC, P_RID or P_XLAT
function automatic bit [15:0] pasid_reg(side_e side, int index, bit [15:0] field);
  return ((side == SIDE_H) ? R_PASID_H : R_PASID_C) + 16'(16 * index) + field;
endfunction

// a PASID prefix dword; bits [21:20] are reserved
function automatic bit [31:0] nk_pasid_prefix(bit [19:0] pasid, bit exe = 0, bit priv = 0);
  return {PFX_PASID, priv, exe, 2'b00, pasid};
endfunction

// tracker block of the port the requests leave on
function automatic bit [15:0] npt_block(side_e egress);
  return (egress == SIDE_H) ? R_NPT_H : R_NPT_C;
endfunction

function automatic bit [15:0] counter_reg(side_e side, int index);
  return ((side == SIDE_H) ? R_CNT_H : R_CNT_C) + 16'(4 * index);
endfunction

// containment drop counter of a side, CDROP_LOG or CDROP_MSIX
function automatic bit [15:0] cdrop_reg(side_e side, int index);
  return ((side == SIDE_H) ? R_CDROP_H : R_CDROP_C) + 16'(4 * index);
endfunction

function automatic side_e other_side(side_e side);
  return (side == SIDE_H) ? SIDE_C : SIDE_H;
endfunction

function automatic string side_name(side_e side);
  return (side == SIDE_H) ? "H" : "C";
endfunction
