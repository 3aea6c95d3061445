// Sparse byte memory behind one controller; unwritten bytes read as a fixed pattern

class nk_mem;
  string name;
  byte unsigned bytes[bit [63:0]];
  bit [7:0] fill_seed;

  function new(string name, bit [7:0] fill_seed);
    this.name = name;
    this.fill_seed = fill_seed;
  endfunction

  function byte unsigned read_byte(bit [63:0] addr);
    if (bytes.exists(addr)) return bytes[addr];
    return 8'(addr[7:0] ^ addr[15:8] ^ addr[23:16] ^ addr[31:24] ^ addr[39:32] ^ fill_seed);
  endfunction

  function void write_byte(bit [63:0] addr, byte unsigned value);
    bytes[addr] = value;
  endfunction

  function bit [31:0] read_dword(bit [63:0] addr);
    bit [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = read_byte(addr + i);
    return value;
  endfunction

  function bit [63:0] read_qword(bit [63:0] addr);
    return {read_dword(addr + 4), read_dword(addr)};
  endfunction

  function bit written(bit [63:0] addr);
    return bytes.exists(addr);
  endfunction

  // A memory write TLP; byte enables apply to the first and last dword.
  function void write_tlp(nk_tlp tlp);
    bit [63:0] base;
    int unsigned count;
    base  = {tlp.addr[63:2], 2'b00};
    count = tlp.payload.size();
    for (int k = 0; k < count; k++) begin
      int unsigned dword = k / 4;
      bit enabled;
      if (dword == 0) enabled = tlp.first_be[k%4];
      else if (dword == tlp.length_dw() - 1) enabled = tlp.last_be[k%4];
      else enabled = 1;
      if (enabled) write_byte(base + k, tlp.payload[k]);
    end
  endfunction

  function void clear();
    bytes.delete();
  endfunction
endclass
