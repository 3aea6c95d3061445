// One TLP as the testbench sees it: header fields, payload and where it has been

typedef enum int {
  CR_P   = 0,
  CR_NP  = 1,
  CR_CPL = 2
} nk_cr_type_e;

localparam int unsigned NUM_CR_TYPES = 3;

typedef bit [DATA_W-1:0] nk_beat_t;

// Halves per beat of the build under test, set once by the environment. The x16 build
// carries two x8 beats side by side, and everything that counts beats counts halves there.
class nk_build;
  static int unsigned lanes = 1;
endclass

class nk_tlp;
  static int unsigned next_id;
  int unsigned id;

  // header
  bit [7:0] fmt_type;
  bit [2:0] tc;
  bit [2:0] attr;
  bit ln;
  bit th;
  bit td;
  bit ep;
  bit [1:0] at;
  bit [9:0] length;
  bit [15:0] req_id;
  bit [9:0] tag;
  bit [3:0] last_be;
  bit [3:0] first_be;
  bit [63:0] addr;
  bit [1:0] ph;
  bit [15:0] cpl_id;
  bit [2:0] status;
  bit bcm;
  bit [11:0] byte_count;
  bit [6:0] lower_addr;
  bit [7:0] msg_code;
  bit [31:0] msg_dw2;
  bit [31:0] msg_dw3;
  bit [31:0] pad_dw3;

  // End-End TLP prefix beside the header
  bit pfx_valid;
  bit [31:0] pfx;

  // a header given as raw dwords, for types the fields above do not describe
  bit raw_header;
  bit [31:0] raw_dw[4];

  byte unsigned payload[$];

  // placement on the RX pins in the x16 build: the half a TLP must start in (-1 lets the
  // driver choose), and a start right behind the previous TLP with no idle half
  int start_half = -1;
  bit pack = 0;

  // life of the TLP in the testbench
  side_e rx_side;
  longint rx_time = -1;
  longint tx_time = -1;
  longint eop_time = -1;
  // half of the first beat that carried the header, 0 in the default build
  int unsigned rx_half;
  int unsigned tx_half;
  // x16 build: half of the last beat on TX, the TX queue the scoreboard matched the TLP to
  // (nk_coverage::queue_e), and the edge of a lone start before it that left too little
  // credit for it, or -1
  int unsigned tx_end_half;
  int tx_queue = -1;
  longint credit_short_edge = -1;
  bit nullified;
  bit aborted;
  int unsigned sent_beats;
  // cut off on the TX pins with only its last beat missing
  bit cut_at_last_beat;
  int unsigned seq;
  int epoch = -1;
  // every guest's epoch when a chassis TLP is decoded
  int guest_epoch[MAX_GUESTS] = '{default: -1};
  string note;
  longint not_before = -1;
  bit answered;
  nk_tlp answer;
  // cycle in which the reference model expires the read's tag, with no expiry held back
  longint model_expiry = -1;
  nk_tlp forwarded_as;

  function new();
    id = next_id++;
  endfunction

  // classification
  function bit [4:0] tlp_type();
    return fmt_type[4:0];
  endfunction

  function bit is_4dw();
    return fmt_type[5];
  endfunction

  function bit has_data();
    return fmt_type[6];
  endfunction

  function bit is_mem_rd();
    return fmt_type == FT_MRD32 || fmt_type == FT_MRD64;
  endfunction

  function bit is_mem_rd_lock();
    return fmt_type == FT_MRDLK32 || fmt_type == FT_MRDLK64;
  endfunction

  function bit is_mem_wr();
    return fmt_type == FT_MWR32 || fmt_type == FT_MWR64;
  endfunction

  function bit is_cpl();
    return fmt_type inside {FT_CPL, FT_CPLD, FT_CPLLK, FT_CPLDLK};
  endfunction

  function bit is_msg();
    return fmt_type[4:3] == 2'b10;
  endfunction

  function bit is_io();
    return fmt_type == FT_IORD || fmt_type == FT_IOWR;
  endfunction

  function bit is_cfg();
    return fmt_type inside {FT_CFGRD0, FT_CFGWR0, FT_CFGRD1, FT_CFGWR1};
  endfunction

  function bit is_atomic();
    return fmt_type inside {FT_FETCHADD32, FT_FETCHADD64, FT_SWAP32, FT_SWAP64, FT_CAS32, FT_CAS64};
  endfunction

  function bit has_pasid_prefix();
    return pfx_valid && pfx[31:24] == PFX_PASID;
  endfunction

  function bit has_other_prefix();
    return pfx_valid && pfx[31:24] != PFX_PASID;
  endfunction

  function bit is_posted();
    return is_mem_wr() || is_msg();
  endfunction

  function bit is_non_posted();
    return is_mem_rd() || is_mem_rd_lock() || is_io() || is_cfg() || is_atomic();
  endfunction

  // A TLP of a type that PCIe does not define is charged as posted.
  function nk_cr_type_e cr_type();
    if (is_cpl()) return CR_CPL;
    if (is_mem_rd() || is_mem_rd_lock() || is_io() || is_cfg() || is_atomic()) return CR_NP;
    return CR_P;
  endfunction

  // payload dwords as the Length field gives them, 0 meaning 1024
  function int unsigned length_dw();
    if (!has_data()) return 0;
    return (length == 0) ? 1024 : int'(length);
  endfunction

  // the Length field in dwords, whether or not the TLP carries data
  function int unsigned length_dw_any();
    return (length == 0) ? 1024 : int'(length);
  endfunction

  // data credits charged from the header
  function int unsigned data_credits();
    return (length_dw() + 3) / 4;
  endfunction

  function int unsigned payload_dw();
    return (payload.size() + 3) / 4;
  endfunction

  function bit payload_length_bad();
    return has_data() && payload_dw() != length_dw();
  endfunction

  function int unsigned beats();
    int unsigned tail;
    tail = (payload_dw() > 12) ? payload_dw() - 12 : 0;
    return 1 + (tail + 15) / 16;
  endfunction

  // An x16 half holds what an x8 beat holds.
  function int unsigned halves();
    return beats();
  endfunction

  // RX cycles the TLP spans, from its first half
  function int unsigned rx_beats();
    if (nk_build::lanes == 1) return beats();
    return (rx_half + halves() - 1) / 2 + 1;
  endfunction

  // ingress order across both halves: the low half of a beat comes first
  function longint rx_order();
    return 2 * rx_time + rx_half;
  endfunction

  function longint tx_order();
    return 2 * tx_time + tx_half;
  endfunction

  // header dwords in PCIe bit numbering
  function void header_dwords(output bit [31:0] dw[4]);
    if (raw_header) begin
      dw = raw_dw;
      return;
    end
    dw[0] = {fmt_type, tag[9], tc, tag[8], attr[2], ln, th, td, ep, attr[1:0], at, length};
    dw[1] = 0;
    dw[2] = 0;
    dw[3] = 0;
    if (is_cpl()) begin
      dw[1] = {cpl_id, status, bcm, byte_count};
      dw[2] = {req_id, tag[7:0], 1'b0, lower_addr};
    end else if (is_msg()) begin
      dw[1] = {req_id, tag[7:0], msg_code};
      dw[2] = msg_dw2;
      dw[3] = msg_dw3;
    end else begin
      dw[1] = {req_id, tag[7:0], last_be, first_be};
      if (is_4dw()) begin
        dw[2] = addr[63:32];
        dw[3] = {addr[31:2], ph};
      end else begin
        dw[2] = {addr[31:2], ph};
      end
    end
    if (!is_4dw()) dw[3] = pad_dw3;
  endfunction

  function void set_from_header(bit [31:0] dw[4]);
    fmt_type = dw[0][31:24];
    tag[9] = dw[0][23];
    tc = dw[0][22:20];
    tag[8] = dw[0][19];
    attr[2] = dw[0][18];
    ln = dw[0][17];
    th = dw[0][16];
    td = dw[0][15];
    ep = dw[0][14];
    attr[1:0] = dw[0][13:12];
    at = dw[0][11:10];
    length = dw[0][9:0];
    pad_dw3 = is_4dw() ? 32'h0 : dw[3];
    if (is_cpl()) begin
      cpl_id = dw[1][31:16];
      status = dw[1][15:13];
      bcm = dw[1][12];
      byte_count = dw[1][11:0];
      req_id = dw[2][31:16];
      tag[7:0] = dw[2][15:8];
      lower_addr = dw[2][6:0];
    end else if (is_msg()) begin
      req_id   = dw[1][31:16];
      tag[7:0] = dw[1][15:8];
      msg_code = dw[1][7:0];
      msg_dw2  = dw[2];
      msg_dw3  = dw[3];
    end else begin
      req_id   = dw[1][31:16];
      tag[7:0] = dw[1][15:8];
      last_be  = dw[1][7:4];
      first_be = dw[1][3:0];
      if (is_4dw()) begin
        addr = {dw[2], dw[3][31:2], 2'b00};
        ph   = dw[3][1:0];
      end else begin
        addr = {32'h0, dw[2][31:2], 2'b00};
        ph   = dw[2][1:0];
      end
    end
  endfunction

  // beats as they go on the pins; the last beat's dword count comes back
  function void to_beats(ref nk_beat_t beat_list[$], output int unsigned last_dw_count);
    bit [31:0] dw[4];
    nk_beat_t beat;
    int unsigned total_dw;
    int unsigned used;
    header_dwords(dw);
    beat_list.delete();
    beat = '0;
    for (int i = 0; i < 4; i++) beat[32*i+:32] = dw[i];
    for (int k = 0; k < payload.size(); k++) begin
      if (k == FIRST_BEAT_BYTES || (k > FIRST_BEAT_BYTES && (k - FIRST_BEAT_BYTES) % BEAT_BYTES == 0)) begin
        beat_list.push_back(beat);
        beat = '0;
      end
      if (k < FIRST_BEAT_BYTES) beat[HDR_W+8*k+:8] = payload[k];
      else beat[8*((k-FIRST_BEAT_BYTES)%BEAT_BYTES)+:8] = payload[k];
    end
    beat_list.push_back(beat);
    total_dw = HDR_SLOT_DW + payload_dw();
    if (beat_list.size() == 1) begin
      last_dw_count = total_dw;
    end else begin
      used = HDR_SLOT_DW + 12 + 16 * (beat_list.size() - 2);
      last_dw_count = total_dw - used;
    end
  endfunction

  // the inverse of to_beats; returns an empty string or what was wrong
  function string from_beats(nk_beat_t beat_list[$], int unsigned last_dw_count);
    bit [31:0] dw[4];
    int unsigned payload_dwords;
    if (beat_list.size() == 0) return "no beats";
    for (int i = 0; i < 4; i++) dw[i] = beat_list[0][32*i+:32];
    set_from_header(dw);
    if (last_dw_count < 1 || last_dw_count > BEAT_DW)
      return $sformatf("dw_count %0d", last_dw_count);
    if (beat_list.size() == 1) begin
      if (last_dw_count < HDR_SLOT_DW)
        return $sformatf("one-beat TLP with dw_count %0d", last_dw_count);
      payload_dwords = last_dw_count - HDR_SLOT_DW;
    end else begin
      payload_dwords = 12 + 16 * (beat_list.size() - 2) + last_dw_count;
    end
    payload.delete();
    for (int k = 0; k < 4 * payload_dwords; k++) begin
      if (k < FIRST_BEAT_BYTES) payload.push_back(beat_list[0][HDR_W+8*k+:8]);
      else
        payload.push_back(
            beat_list[1+(k-FIRST_BEAT_BYTES)/BEAT_BYTES][8*((k-FIRST_BEAT_BYTES)%BEAT_BYTES)+:8]);
    end
    return "";
  endfunction

  function nk_tlp copy();
    nk_tlp other = new();
    other.fmt_type = fmt_type;
    other.tc = tc;
    other.attr = attr;
    other.ln = ln;
    other.th = th;
    other.td = td;
    other.ep = ep;
    other.at = at;
    other.length = length;
    other.req_id = req_id;
    other.tag = tag;
    other.last_be = last_be;
    other.first_be = first_be;
    other.addr = addr;
    other.ph = ph;
    other.cpl_id = cpl_id;
    other.status = status;
    other.bcm = bcm;
    other.byte_count = byte_count;
    other.lower_addr = lower_addr;
    other.msg_code = msg_code;
    other.msg_dw2 = msg_dw2;
    other.msg_dw3 = msg_dw3;
    other.pad_dw3 = pad_dw3;
    other.pfx_valid = pfx_valid;
    other.pfx = pfx;
    other.raw_header = raw_header;
    other.raw_dw = raw_dw;
    other.payload = payload;
    other.rx_side = rx_side;
    other.note = note;
    other.start_half = start_half;
    other.pack = pack;
    return other;
  endfunction

  // Set Fmt from the address, as a forwarded header must.
  function void set_addr_form(bit [63:0] new_addr);
    addr = new_addr;
    if (is_mem_wr() || is_mem_rd() || is_mem_rd_lock() || is_atomic())
      fmt_type[5] = (new_addr[63:32] != 0);
  endfunction

  function string kind_name();
    case (fmt_type)
      FT_MRD32: return "MRd32";
      FT_MRD64: return "MRd64";
      FT_MRDLK32: return "MRdLk32";
      FT_MRDLK64: return "MRdLk64";
      FT_MWR32: return "MWr32";
      FT_MWR64: return "MWr64";
      FT_IORD: return "IORd";
      FT_IOWR: return "IOWr";
      FT_CFGRD0: return "CfgRd0";
      FT_CFGWR0: return "CfgWr0";
      FT_CFGRD1: return "CfgRd1";
      FT_CFGWR1: return "CfgWr1";
      FT_CPL: return "Cpl";
      FT_CPLD: return "CplD";
      FT_CPLLK: return "CplLk";
      FT_CPLDLK: return "CplDLk";
      default: begin
        if (is_msg()) return has_data() ? "MsgD" : "Msg";
        if (is_atomic()) return "AtomicOp";
        return $sformatf("type_%02h", fmt_type);
      end
    endcase
  endfunction

  function string sprint();
    string text;
    text = $sformatf("#%0d %s len=%0d", id, kind_name(), length);
    if (is_cpl())
      text = {
        text,
        $sformatf(
            " cpl_id=%04h st=%0d bc=%0d la=%02h rid=%04h tag=%03h",
            cpl_id,
            status,
            byte_count,
            lower_addr,
            req_id,
            tag
        )
      };
    else if (is_msg()) text = {text, $sformatf(" rid=%04h code=%02h", req_id, msg_code)};
    else
      text = {
        text,
        $sformatf(" rid=%04h tag=%03h be=%h%h addr=%016h", req_id, tag, last_be, first_be, addr)
      };
    text = {text, $sformatf(" tc=%0d attr=%0d ep=%0d pl=%0d", tc, attr, ep, payload.size())};
    if (pfx_valid) text = {text, $sformatf(" pfx=%08h", pfx)};
    if (rx_time >= 0) text = {text, $sformatf(" rx@%0d", rx_time)};
    if (rx_time >= 0 && nk_build::lanes > 1) text = {text, rx_half ? "H" : "L"};
    if (tx_time >= 0) text = {text, $sformatf(" tx@%0d", tx_time)};
    if (tx_time >= 0 && nk_build::lanes > 1) text = {text, tx_half ? "H" : "L"};
    if (nullified) text = {text, " nullified"};
    if (aborted) text = {text, " aborted"};
    return text;
  endfunction

  function string prefix_text();
    return pfx_valid ? $sformatf("%08h", pfx) : "none";
  endfunction

  // Compare the header and payload that the bridge must carry; empty when equal. The whole
  // header slot is compared, so the padding dword of a 3-DW header and TD count as well.
  function string compare(nk_tlp other, bit check_tag = 1);
    bit [31:0] mine  [4];
    bit [31:0] theirs[4];
    header_dwords(mine);
    other.header_dwords(theirs);
    if (!check_tag) begin
      mine[0][23]   = 0;
      mine[0][19]   = 0;
      theirs[0][23] = 0;
      theirs[0][19] = 0;
      if (is_cpl()) begin
        mine[2][15:8]   = 0;
        theirs[2][15:8] = 0;
      end else begin
        mine[1][15:8]   = 0;
        theirs[1][15:8] = 0;
      end
    end
    for (int i = 0; i < 4; i++)
    if (mine[i] !== theirs[i])
      return $sformatf("header dword %0d: expected %08h, got %08h", i, mine[i], theirs[i]);
    if (pfx_valid != other.pfx_valid || pfx_valid && pfx != other.pfx)
      return $sformatf("prefix: expected %s, got %s", prefix_text(), other.prefix_text());
    if (payload.size() != other.payload.size())
      return $sformatf(
          "payload of %0d bytes expected, %0d seen", payload.size(), other.payload.size()
      );
    for (int k = 0; k < payload.size(); k++)
    if (payload[k] != other.payload[k])
      return $sformatf(
          "payload byte %0d: expected %02h, got %02h", k, payload[k], other.payload[k]
      );
    return "";
  endfunction
endclass

// byte count and lower address of a memory read, by the PCIe rules
function automatic int unsigned nk_read_byte_count(int unsigned length_dw, bit [3:0] first_be,
                                                   bit [3:0] last_be);
  int unsigned lead;
  int unsigned trail;
  if (length_dw == 1) begin
    if (first_be == 0) return 1;
    lead  = first_be[0] ? 0 : first_be[1] ? 1 : first_be[2] ? 2 : 3;
    trail = first_be[3] ? 0 : first_be[2] ? 1 : first_be[1] ? 2 : 3;
    return 4 - lead - trail;
  end
  lead  = first_be[0] ? 0 : first_be[1] ? 1 : first_be[2] ? 2 : 3;
  trail = last_be[3] ? 0 : last_be[2] ? 1 : last_be[1] ? 2 : 3;
  return 4 * length_dw - lead - trail;
endfunction

function automatic bit [6:0] nk_read_lower_addr(bit [63:0] addr, bit [3:0] first_be);
  int unsigned lead;
  lead = first_be[0] ? 0 : first_be[1] ? 1 : first_be[2] ? 2 : first_be[3] ? 3 : 0;
  return {addr[6:2], 2'b00} + 7'(lead);
endfunction
