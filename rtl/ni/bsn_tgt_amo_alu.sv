// bsn_tgt_amo_alu: ALU of the target NI's atomic unit (AXI5 AtomicStore, Load, Swap, Compare).
// Function: from the old value (the R beat of the unit's read) and the atomic's outbound data (a
// container of two beats), computes the new value on the byte lanes of the address and its write
// strobes. Stage A1 aligns: shifts the old value, the operand (or compare value) and the swap
// value to lane 0, byte-reverses them for big-endian Store and Load, masks them to the value's
// bytes and sign- or zero-extends the 64-bit operands to 65 bits. Stage A2 computes the 64-bit
// sum, the 65-bit magnitude compare, the equality of the compare value (up to the data width)
// and CLR/EOR/SET. Stage A3 selects by operation, reverses back, shifts to the lanes of the
// address and forms the strobes: none when the read failed (in_err) or a Compare did not match.
// Latency: 3 cycles from in_valid to out_valid; fully pipelined, one operation per cycle, no
// stall (the caller always takes the result).
// Handshakes: in_valid / out_valid pulses, no ready.
module bsn_tgt_amo_alu #(
    parameter int unsigned DATA_W = 128,                // data width: 64 or 128
    parameter int unsigned TAG_W  = 2,                  // caller's tag carried with the operation
    parameter int unsigned LANE_W = $clog2(DATA_W / 8)
) (
    // Clock and synchronous reset (pipeline valid flags)
    input  logic                clk,
    input  logic                rst,
    // Operation
    input  logic                in_valid,
    input  logic [   TAG_W-1:0] in_tag,
    input  logic [         5:0] in_atop,    // AWATOP
    input  logic [         2:0] in_vlog,    // log2 of the value's bytes (0 to LANE_W)
    input  logic [  LANE_W-1:0] in_off,     // byte offset of the value within the beat
    input  logic [    LANE_W:0] in_coff,    // byte offset of the operand in the container
    input  logic [2*DATA_W-1:0] in_cont,    // outbound data: beat of lower address in the low half
    input  logic [  DATA_W-1:0] in_old,     // R beat holding the old value on its lanes
    input  logic                in_err,     // no write: failed read or operation not executed
    // Result
    output logic                out_valid,
    output logic [   TAG_W-1:0] out_tag,
    output logic [  DATA_W-1:0] out_data,   // new value on the lanes of the address
    output logic [DATA_W/8-1:0] out_strb    // its lanes, zero when nothing is written
);

  localparam int unsigned DataB = DATA_W / 8;
  localparam int unsigned ArithW = 64;  // Store and Load values are at most 8 bytes

  if (DATA_W != 64 && DATA_W != 128) begin : g_bad_w
    $error("bsn_tgt_amo_alu: DATA_W must be 64 or 128");
  end


  typedef enum logic [2:0] {
    OP_ADD  = 3'd0,
    OP_CLR  = 3'd1,
    OP_EOR  = 3'd2,
    OP_SET  = 3'd3,
    OP_SMAX = 3'd4,
    OP_SMIN = 3'd5,
    OP_UMAX = 3'd6,
    OP_UMIN = 3'd7
  } amo_op_e;

  // Result kind, decoded in A1.
  typedef enum logic [1:0] {
    KIND_ARITH   = 2'd0,  // Store or Load: op(m, d)
    KIND_SWAP    = 2'd1,  // d
    KIND_COMPARE = 2'd2   // swap value if m == compare value
  } kind_e;

  // Byte reversal of the low 2**vlog bytes of a 64-bit value (bytes above are kept).
  function automatic logic [ArithW-1:0] rev_bytes(logic [ArithW-1:0] v, logic [2:0] vlog);
    logic [ArithW-1:0] o;
    o = v;
    case (vlog)
      3'd1: for (int b = 0; b < 2; b++) o[8*b+:8] = v[8*(1-b)+:8];
      3'd2: for (int b = 0; b < 4; b++) o[8*b+:8] = v[8*(3-b)+:8];
      3'd3: for (int b = 0; b < 8; b++) o[8*b+:8] = v[8*(7-b)+:8];
      default: o = v;
    endcase
    return o;
  endfunction

  // Mask of the low 2**vlog bytes.
  function automatic logic [DATA_W-1:0] byte_mask(logic [2:0] vlog);
    logic [DATA_W-1:0] m;
    for (int b = 0; b < DataB; b++) begin
      m[8*b+:8] = (b < (1 << vlog)) ? 8'hff : 8'h00;
    end
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // A1: align
  // ---------------------------------------------------------------------------------------------
  kind_e              in_kind;
  logic               in_big;
  logic               in_signed;
  logic  [DATA_W-1:0] mask;
  logic  [DATA_W-1:0] old_sh;
  logic  [DATA_W-1:0] d_sh;
  logic  [DATA_W-1:0] swp_sh;
  logic  [DATA_W-1:0] old_al;
  logic  [DATA_W-1:0] d_al;
  logic  [  LANE_W:0] swp_coff;
  logic               sign_old;
  logic               sign_d;

  always_comb begin
    if (in_atop == bsn_pkg::ATOP_COMPARE) begin
      in_kind = KIND_COMPARE;
    end else if (in_atop == bsn_pkg::ATOP_SWAP) begin
      in_kind = KIND_SWAP;
    end else begin
      in_kind = KIND_ARITH;
    end
  end

  assign in_big    = (in_atop[5:4] == bsn_pkg::ATOP_STORE || in_atop[5:4] == bsn_pkg::ATOP_LOAD)
                   && in_atop[3];
  assign in_signed = (amo_op_e'(in_atop[2:0]) == OP_SMAX) || (amo_op_e'(in_atop[2:0]) == OP_SMIN);
  assign mask = byte_mask(in_vlog);
  // The swap value is the other half of the container of twice the value's size.
  assign swp_coff = in_coff ^ ((LANE_W + 1)'(1) << in_vlog);
  assign old_sh = in_old >> (8 * in_off);
  assign d_sh = DATA_W'(in_cont >> (8 * in_coff));
  assign swp_sh = DATA_W'(in_cont >> (8 * swp_coff));

  always_comb begin
    old_al = old_sh & mask;
    d_al   = d_sh & mask;
    if (in_big) begin
      old_al[ArithW-1:0] = rev_bytes(old_al[ArithW-1:0], in_vlog);
      d_al[ArithW-1:0]   = rev_bytes(d_al[ArithW-1:0], in_vlog);
    end
  end

  // 64-bit operands with a zero 65th bit, for the extension.
  logic [ArithW:0] old_lo;
  logic [ArithW:0] d_lo;

  assign old_lo   = {1'b0, old_al[ArithW-1:0]};
  assign d_lo     = {1'b0, d_al[ArithW-1:0]};

  // Sign bit of the value: the top bit of its most significant byte.
  assign sign_old = in_signed && old_al[8*(1<<in_vlog)-1];
  assign sign_d   = in_signed && d_al[8*(1<<in_vlog)-1];

  logic                 a1_valid_q;
  logic    [ TAG_W-1:0] a1_tag_q;
  kind_e                a1_kind_q;
  amo_op_e              a1_op_q;
  logic                 a1_big_q;
  logic    [       2:0] a1_vlog_q;
  logic    [LANE_W-1:0] a1_off_q;
  logic                 a1_err_q;
  logic    [DATA_W-1:0] a1_old_q;
  logic    [DATA_W-1:0] a1_d_q;
  logic    [DATA_W-1:0] a1_swp_q;
  logic    [  ArithW:0] a1_oldx_q;  // 65-bit sign- or zero-extended
  logic    [  ArithW:0] a1_dx_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      a1_valid_q <= 1'b0;
    end else begin
      a1_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      a1_tag_q  <= in_tag;
      a1_kind_q <= in_kind;
      a1_op_q   <= amo_op_e'(in_atop[2:0]);
      a1_big_q  <= in_big;
      a1_vlog_q <= in_vlog;
      a1_off_q  <= in_off;
      a1_err_q  <= in_err;
      a1_old_q  <= old_al;
      a1_d_q    <= d_al;
      a1_swp_q  <= swp_sh & mask;
      for (int b = 0; b <= ArithW; b++) begin
        a1_oldx_q[b] <= (b < 8 * (1 << in_vlog)) ? old_lo[b] : sign_old;
        a1_dx_q[b]   <= (b < 8 * (1 << in_vlog)) ? d_lo[b] : sign_d;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // A2: 64-bit add, 65-bit compare, equality, logical operations (their own stage)
  // ---------------------------------------------------------------------------------------------
  logic [ArithW-1:0] logic_res;

  always_comb begin
    case (a1_op_q)
      OP_CLR:  logic_res = a1_old_q[ArithW-1:0] & ~a1_d_q[ArithW-1:0];
      OP_EOR:  logic_res = a1_old_q[ArithW-1:0] ^ a1_d_q[ArithW-1:0];
      default: logic_res = a1_old_q[ArithW-1:0] | a1_d_q[ArithW-1:0];
    endcase
  end

  logic                 a2_valid_q;
  logic    [ TAG_W-1:0] a2_tag_q;
  kind_e                a2_kind_q;
  amo_op_e              a2_op_q;
  logic                 a2_big_q;
  logic    [       2:0] a2_vlog_q;
  logic    [LANE_W-1:0] a2_off_q;
  logic                 a2_err_q;
  logic    [ArithW-1:0] a2_sum_q;
  logic    [ArithW-1:0] a2_log_q;
  logic                 a2_lt_q;  // m < d, signed or unsigned by the extension
  logic                 a2_eq_q;  // m == compare value
  logic    [ArithW-1:0] a2_old_q;
  logic    [ArithW-1:0] a2_d_q;
  logic    [DATA_W-1:0] a2_swp_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      a2_valid_q <= 1'b0;
    end else begin
      a2_valid_q <= a1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (a1_valid_q) begin
      a2_tag_q  <= a1_tag_q;
      a2_kind_q <= a1_kind_q;
      a2_op_q   <= a1_op_q;
      a2_big_q  <= a1_big_q;
      a2_vlog_q <= a1_vlog_q;
      a2_off_q  <= a1_off_q;
      a2_err_q  <= a1_err_q;
      a2_sum_q  <= a1_old_q[ArithW-1:0] + a1_d_q[ArithW-1:0];
      a2_log_q  <= logic_res;
      a2_lt_q   <= $signed(a1_oldx_q) < $signed(a1_dx_q);
      a2_eq_q   <= (a1_old_q == a1_d_q);
      a2_old_q  <= a1_old_q[ArithW-1:0];
      a2_d_q    <= a1_d_q[ArithW-1:0];
      a2_swp_q  <= a1_swp_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // A3: select, reverse back, shift to the lanes of the address, strobes
  // ---------------------------------------------------------------------------------------------
  logic [ArithW-1:0] arith_res;
  logic [DATA_W-1:0] new_val;
  logic              wr_en;

  always_comb begin
    case (a2_op_q)
      OP_ADD:           arith_res = a2_sum_q;
      OP_SMAX, OP_UMAX: arith_res = a2_lt_q ? a2_d_q : a2_old_q;
      OP_SMIN, OP_UMIN: arith_res = a2_lt_q ? a2_old_q : a2_d_q;
      default:          arith_res = a2_log_q;
    endcase
  end

  always_comb begin
    new_val = '0;
    case (a2_kind_q)
      KIND_SWAP:    new_val[ArithW-1:0] = a2_d_q;
      KIND_COMPARE: new_val = a2_swp_q;
      default:      new_val[ArithW-1:0] = a2_big_q ? rev_bytes(arith_res, a2_vlog_q) : arith_res;
    endcase
    new_val = new_val & byte_mask(a2_vlog_q);
  end

  assign wr_en = !a2_err_q && ((a2_kind_q != KIND_COMPARE) || a2_eq_q);

  logic              out_valid_q;
  logic [ TAG_W-1:0] out_tag_q;
  logic [DATA_W-1:0] out_data_q;
  logic [ DataB-1:0] out_strb_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= a2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (a2_valid_q) begin
      out_tag_q <= a2_tag_q;
      out_data_q <= new_val << (8 * a2_off_q);
      out_strb_q <= wr_en ? (DataB'((DataB + 1)'(1) << (1 << a2_vlog_q)) - DataB'(1)) << a2_off_q
                          : '0;
    end
  end

  assign out_valid = out_valid_q;
  assign out_tag   = out_tag_q;
  assign out_data  = out_data_q;
  assign out_strb  = out_strb_q;

endmodule
