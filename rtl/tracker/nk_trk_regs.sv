// Tracker registers at RB_TRACKER. Both register channels can write in one cycle, and a byte
// that both write takes the chassis channel's value, as if the host's write came first.
// Reads return the state before the cycle's writes. Writes to the timer registers reach the
// cut timer one cycle after they are applied, from registers, because the write decode
// arrives too late in the cycle for the timer's adders. The ring mask follows a RING_SIZE
// write one cycle later for the same reason.
module nk_trk_regs
  import nk_pkg::*;
#(
    parameter int unsigned RING_IDX_W = 20
) (
    input logic clk,
    input logic rst_n,

    nk_csr_if.slave csr,

    // settings
    output logic enable,
    output logic [31:0] stall_limit,
    output logic [ADDR_W-1:4] ring_base,
    output logic [RING_IDX_W-1:0] ring_mask,
    output logic [RING_IDX_W-1:0] ring_cons,
    output logic [ADDR_W-1:2] crec_addr,
    output logic [ADDR_W-1:2] pidx_addr,

    // cut and timer controls
    output logic cut_write,
    output logic timer_load,
    output logic [TIME_W-1:0] timer_load_value,
    output logic cmp_write,
    output logic [TIME_W-1:0] cmp_value,
    output logic cmp_enable_next,
    output logic [31:0] period_next,

    // state shown in the registers
    input logic init_done,
    input logic draining,
    input logic parity,
    input logic pool_full,
    input logic [RING_IDX_W-1:0] ring_prod,
    input logic [EPOCH_W-1:0] epoch,
    input logic [TIME_W-1:0] timer,
    input logic [TIME_W-1:0] cmp,
    input logic [1:0] ovf_parity,

    // status and counter events
    input logic ovf_set,
    input logic overrun_set,
    input logic [2:0] records_written,
    input logic epoch_done,
    input logic park_start,
    input logic discard,

    output logic ovf_sticky,
    output logic ovf_irq
);

  localparam int unsigned QW_W = 4;
  localparam logic [CSR_QW_ADDR_W-1:0] BLOCK_QW = CSR_QW_ADDR_W'(RB_TRACKER >> 3);
  localparam int unsigned RING_SIZE_W = RING_IDX_W + 1;

  // quadword offsets in the block; the low dword is the first name
  localparam logic [QW_W-1:0] Q_CTRL_STATUS = 4'd0;
  localparam logic [QW_W-1:0] Q_RING_BASE = 4'd1;
  localparam logic [QW_W-1:0] Q_SIZE_CONS = 4'd2;
  localparam logic [QW_W-1:0] Q_PROD = 4'd3;
  localparam logic [QW_W-1:0] Q_CREC = 4'd4;
  localparam logic [QW_W-1:0] Q_PIDX = 4'd5;
  localparam logic [QW_W-1:0] Q_CUT_EPOCH = 4'd6;
  localparam logic [QW_W-1:0] Q_TIMER = 4'd7;
  localparam logic [QW_W-1:0] Q_TIMER_LOAD = 4'd8;
  localparam logic [QW_W-1:0] Q_CMP = 4'd9;
  localparam logic [QW_W-1:0] Q_TCTRL_PERIOD = 4'd10;
  localparam logic [QW_W-1:0] Q_STALL_OVF = 4'd11;
  localparam logic [QW_W-1:0] Q_CNT_RECORDS_EPOCHS = 4'd12;
  localparam logic [QW_W-1:0] Q_CNT_POOL_DISCARD = 4'd13;
  localparam int unsigned NUM_QW = 14;

  localparam logic [RING_SIZE_W-1:0] RING_SIZE_RESET = RING_SIZE_W'(16);

  // per byte, the chassis channel's byte wins over the host's, which wins over the old one
  function automatic logic [31:0] pick_dw(
      input logic [31:0] old, input logic [31:0] host_data, input logic [3:0] host_strb,
      input logic [31:0] chassis_data, input logic [3:0] chassis_strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = chassis_strb[b] ? chassis_data[8*b+:8] :
          host_strb[b] ? host_data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  // register state
  logic [ADDR_W-1:0] crec_q;
  logic [ADDR_W-1:0] pidx_q;
  logic [RING_SIZE_W-1:0] ring_size;
  logic [TIME_W-1:0] load_q;
  logic load_pending;
  logic cmp_pending;
  logic [TIME_W-1:0] cmp_written;
  logic [TIME_W-1:0] cmp_reg;
  logic cmp_enable;
  logic overrun_sticky;
  logic [31:0] period;
  logic [31:0] records_cnt;
  logic [31:0] epochs_cnt;
  logic [31:0] poolfull_cnt;
  logic [31:0] discard_cnt;

  // next state
  logic enable_n;
  logic [31:0] stall_limit_n;
  logic [ADDR_W-1:4] ring_base_n;
  logic [RING_SIZE_W-1:0] ring_size_n;
  logic [RING_IDX_W-1:0] ring_cons_n;
  logic [ADDR_W-1:0] crec_n;
  logic [ADDR_W-1:0] pidx_n;
  logic [TIME_W-1:0] load_n;
  logic [TIME_W-1:0] cmp_n;
  logic [31:0] period_n;
  logic cmp_enable_n;
  logic load_write;
  logic cmp_update;
  logic ovf_clear;
  logic overrun_clear;
  logic [3:0] cnt_clear;

  assign crec_addr = {crec_q[ADDR_W-1:5], 3'd0};
  assign pidx_addr = pidx_q[ADDR_W-1:2];
  // timer controls, one cycle after the write
  assign timer_load = load_pending;
  assign timer_load_value = load_q;
  assign cmp_write = cmp_pending;
  assign cmp_value = cmp_written;
  assign cmp_enable_next = cmp_enable;
  assign period_next = period;

  // COMPARE as software sees it, with a write still on its way to the timer
  assign cmp_reg = cmp_pending ? cmp_written : cmp;

  // Writes. Each channel's qword is decoded on its own, and every register picks its bytes
  // from both channels at once, the chassis byte over the host byte. The strobes are gated
  // per register rather than once per channel, which keeps each decode net small.
  logic [NUM_SIDES-1:0][NUM_QW-1:0] write_qw;
  logic [NUM_SIDES-1:0][NUM_QW-1:0][3:0] strb_lo;
  logic [NUM_SIDES-1:0][NUM_QW-1:0][3:0] strb_hi;
  logic [NUM_SIDES-1:0][31:0] data_lo;
  logic [NUM_SIDES-1:0][31:0] data_hi;

  always_comb begin
    for (int side = 0; side < NUM_SIDES; side++) begin
      logic hit;
      hit = csr.req[side] && csr.write[side]
          && (csr.addr[side][CSR_QW_ADDR_W-1:QW_W] == BLOCK_QW[CSR_QW_ADDR_W-1:QW_W]);
      for (int q = 0; q < NUM_QW; q++) begin
        write_qw[side][q] = hit && csr.addr[side][QW_W-1:0] == QW_W'(q);
        strb_lo[side][q]  = {4{write_qw[side][q]}} & csr.strb[side][3:0];
        strb_hi[side][q]  = {4{write_qw[side][q]}} & csr.strb[side][7:4];
      end
      data_lo[side] = csr.wdata[side][31:0];
      data_hi[side] = csr.wdata[side][63:32];
    end
  end

  // one dword of register q, low or high half of the qword
  function automatic logic [31:0] pick_lo(input logic [31:0] old, input logic [QW_W-1:0] q);
    return pick_dw(old, data_lo[SIDE_H], strb_lo[SIDE_H][q], data_lo[SIDE_C], strb_lo[SIDE_C][q]);
  endfunction

  function automatic logic [31:0] pick_hi(input logic [31:0] old, input logic [QW_W-1:0] q);
    return pick_dw(old, data_hi[SIDE_H], strb_hi[SIDE_H][q], data_hi[SIDE_C], strb_hi[SIDE_C][q]);
  endfunction

  // one bit of the low half
  function automatic logic pick_bit(input logic old, input logic [QW_W-1:0] q,
                                    input int unsigned bit_idx);
    if (strb_lo[SIDE_C][q][bit_idx/8]) return data_lo[SIDE_C][bit_idx];
    if (strb_lo[SIDE_H][q][bit_idx/8]) return data_lo[SIDE_H][bit_idx];
    return old;
  endfunction

  always_comb begin
    enable_n = pick_bit(enable, Q_CTRL_STATUS, 0);
    ring_base_n[31:4] = 28'(pick_lo({ring_base[31:4], 4'd0}, Q_RING_BASE) >> 4);
    ring_base_n[63:32] = pick_hi(ring_base[63:32], Q_RING_BASE);
    ring_size_n = RING_SIZE_W'(pick_lo(32'(ring_size), Q_SIZE_CONS));
    ring_cons_n = RING_IDX_W'(pick_hi(32'(ring_cons), Q_SIZE_CONS));

    crec_n = crec_q;
    if (write_qw[SIDE_H][Q_CREC] || write_qw[SIDE_C][Q_CREC]) begin
      crec_n[31:0]  = pick_lo(crec_q[31:0], Q_CREC) & 32'hFFFF_FFE0;
      crec_n[63:32] = pick_hi(crec_q[63:32], Q_CREC);
    end
    pidx_n = pidx_q;
    if (write_qw[SIDE_H][Q_PIDX] || write_qw[SIDE_C][Q_PIDX]) begin
      pidx_n[31:0]  = pick_lo(pidx_q[31:0], Q_PIDX) & 32'hFFFF_FFFC;
      pidx_n[63:32] = pick_hi(pidx_q[63:32], Q_PIDX);
    end

    load_n = {pick_hi(load_q[63:32], Q_TIMER_LOAD), pick_lo(load_q[31:0], Q_TIMER_LOAD)};
    cmp_n = {pick_hi(cmp_reg[63:32], Q_CMP), pick_lo(cmp_reg[31:0], Q_CMP)};
    cmp_enable_n = pick_bit(cmp_enable, Q_TCTRL_PERIOD, 0);
    period_n = pick_hi(period, Q_TCTRL_PERIOD);
    stall_limit_n = pick_lo(stall_limit, Q_STALL_OVF);

    cut_write = 1'b0;
    load_write = 1'b0;
    cmp_update = 1'b0;
    ovf_clear = 1'b0;
    overrun_clear = 1'b0;
    cnt_clear = '0;
    for (int side = 0; side < NUM_SIDES; side++) begin
      if (strb_lo[side][Q_CUT_EPOCH][0] && data_lo[side][0]) cut_write = 1'b1;
      if (strb_hi[side][Q_TIMER_LOAD] != '0) load_write = 1'b1;
      if ((strb_lo[side][Q_CMP] | strb_hi[side][Q_CMP]) != '0) cmp_update = 1'b1;
      if (strb_hi[side][Q_STALL_OVF][0] && data_hi[side][0]) ovf_clear = 1'b1;
      if (strb_hi[side][Q_STALL_OVF][0] && data_hi[side][1]) overrun_clear = 1'b1;
      if (strb_lo[side][Q_CNT_RECORDS_EPOCHS] != '0) cnt_clear[0] = 1'b1;
      if (strb_hi[side][Q_CNT_RECORDS_EPOCHS] != '0) cnt_clear[1] = 1'b1;
      if (strb_lo[side][Q_CNT_POOL_DISCARD] != '0) cnt_clear[2] = 1'b1;
      if (strb_hi[side][Q_CNT_POOL_DISCARD] != '0) cnt_clear[3] = 1'b1;
    end
  end

  // settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      stall_limit <= '0;
      ring_base <= '0;
      ring_size <= RING_SIZE_RESET;
      ring_mask <= RING_IDX_W'(RING_SIZE_RESET - 1'b1);
      ring_cons <= '0;
      crec_q <= '0;
      pidx_q <= '0;
      load_q <= '0;
      load_pending <= 1'b0;
      cmp_pending <= 1'b0;
      cmp_written <= '0;
      period <= '0;
      cmp_enable <= 1'b0;
    end else begin
      enable <= enable_n;
      stall_limit <= stall_limit_n;
      ring_base <= ring_base_n;
      ring_size <= ring_size_n;
      ring_mask <= RING_IDX_W'(ring_size - 1'b1);
      ring_cons <= ring_cons_n;
      crec_q <= crec_n;
      pidx_q <= pidx_n;
      load_q <= load_n;
      load_pending <= load_write;
      cmp_pending <= cmp_update;
      cmp_written <= cmp_n;
      period <= period_n;
      cmp_enable <= cmp_enable_n;
    end
  end

  // sticky status; a hardware set wins over a clear in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ovf_sticky <= 1'b0;
      overrun_sticky <= 1'b0;
      ovf_irq <= 1'b0;
    end else begin
      ovf_sticky <= ovf_set || (ovf_sticky && !ovf_clear);
      overrun_sticky <= overrun_set || (overrun_sticky && !overrun_clear);
      ovf_irq <= ovf_set && !ovf_sticky;
    end
  end

  // Counters. A write clears, and an event of the same cycle counts after the clear. The
  // clear comes late from the CSR decode, so it selects after the increment, not before it.
  //
  // The record count comes late from the log writer, so only the low three bits add it in its
  // cycle. Their carry is registered and joins the upper bits one cycle later, and a read adds
  // a carry still on its way, so the count reads exactly as a plain sum would. Synthesis folds
  // a carry that selects the upper bits or the upper bits plus one back into one slow
  // incrementer, which is why the carry waits in a register.
  localparam int unsigned REC_LO_W = 3;

  logic [REC_LO_W-1:0] records_lo;
  logic [31:REC_LO_W] records_hi;
  logic records_carry;
  logic [REC_LO_W:0] records_lo_sum;

  assign records_lo_sum = {1'b0, records_lo} + (REC_LO_W + 1)'(records_written);
  assign records_cnt = {records_hi + (32 - REC_LO_W)'(records_carry), records_lo};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records_lo   <= '0;
      records_hi   <= '0;
      records_carry <= 1'b0;
      epochs_cnt   <= '0;
      poolfull_cnt <= '0;
      discard_cnt  <= '0;
    end else begin
      if (cnt_clear[0]) begin
        records_lo <= records_written;
        records_hi <= '0;
        records_carry <= 1'b0;
      end else begin
        records_lo <= records_lo_sum[REC_LO_W-1:0];
        records_hi <= records_hi + (32 - REC_LO_W)'(records_carry);
        records_carry <= records_lo_sum[REC_LO_W];
      end
      epochs_cnt   <= cnt_clear[1] ? 32'(epoch_done) : epochs_cnt + 32'(epoch_done);
      poolfull_cnt <= cnt_clear[2] ? 32'(park_start) : poolfull_cnt + 32'(park_start);
      discard_cnt  <= cnt_clear[3] ? 32'(discard) : discard_cnt + 32'(discard);
    end
  end

  // reads
  function automatic logic [63:0] read_qword(input logic [QW_W-1:0] qw);
    case (qw)
      Q_CTRL_STATUS: return {28'd0, pool_full, parity, draining, init_done, 31'd0, enable};
      Q_RING_BASE: return {ring_base, 4'd0};
      Q_SIZE_CONS: return {32'(ring_cons), 32'(ring_size)};
      Q_PROD: return {32'd0, 32'(ring_prod)};
      Q_CREC: return crec_q;
      Q_PIDX: return pidx_q;
      Q_CUT_EPOCH: return {epoch, 32'd0};
      Q_TIMER: return timer;
      Q_TIMER_LOAD: return load_q;
      Q_CMP: return cmp_reg;
      Q_TCTRL_PERIOD: return {period, 31'd0, cmp_enable};
      Q_STALL_OVF: return {28'd0, ovf_parity, overrun_sticky, ovf_sticky, stall_limit};
      Q_CNT_RECORDS_EPOCHS: return {epochs_cnt, records_cnt};
      Q_CNT_POOL_DISCARD: return {discard_cnt, poolfull_cnt};
      default: return '0;
    endcase
  endfunction

  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_read
    logic read_hit;

    assign read_hit = csr.req[side] && !csr.write[side]
        && (csr.addr[side][CSR_QW_ADDR_W-1:QW_W] == BLOCK_QW[CSR_QW_ADDR_W-1:QW_W]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        csr.rdata[side] <= '0;
      end else begin
        csr.rdata[side] <= read_hit ? read_qword(csr.addr[side][QW_W-1:0]) : '0;
      end
    end
  end

endmodule
