// One-beat bridge-made completion into the LC queue
interface nk_lcwr_if;
  import nk_pkg::*;

  logic valid;
  logic ready;
  logic [HDR_W-1:0] hdr;
  logic [63:0] data;
  logic [1:0] data_dw;

  modport src(output valid, hdr, data, data_dw, input ready);
  modport dst(input valid, hdr, data, data_dw, output ready);
endinterface
