// bsn_qos_bucket: token bucket of one direction of the QoS regulator.
// Function: tokens in bytes with QOS_RATE_FRAC_W fractional bits, signed. Every cycle the rate
// is added and the sum is limited to the depth; an admitted request subtracts its bytes. The
// subtraction is taken one cycle after the address handshake, from the gate's registered byte
// count (hs_q, hs_bytes_q), so that no input port feeds the adder: tok_q then exceeds the true
// token count by the bytes of the previous cycle's handshake. The admission compare takes that
// charge off first (whole bytes, from registers), then compares the result with the bytes of
// the request at up, (req_len + 1) << req_size, in the request's own cycle.
// Timing: one three-operand add and one four-operand compare (sign of the sum less the depth)
// side by side, then a 2:1 multiplexer. Compare: a 19-bit subtraction of registers, then per
// size an 8-bit compare with req_len, and req_size selects; no adder after an input port.
// Latency: tokens follow the set one cycle after apply (full at the new depth).
// Handshakes: none. tok_full is 1 with the bucket disabled.
module bsn_qos_bucket
  import bsn_qos_pkg::*;
#(
    parameter int unsigned TOK_W = QOS_DEPTH_W + 2 + QOS_RATE_FRAC_W
) (
    // Clock and synchronous reset (agent domain)
    input  logic                              clk,
    input  logic                              rst,
    // Applied settings of the direction, and the apply strobe with the depth of the new set
    input  logic                              bucket_en,
    input  logic        [     QOS_RATE_W-1:0] rate,
    input  logic        [    QOS_DEPTH_W-1:0] depth,
    input  logic                              apply,
    input  logic        [    QOS_DEPTH_W-1:0] apply_depth,
    // Address handshake of the previous cycle and its bytes (from the gate)
    input  logic                              hs_q,
    input  logic        [QOS_REQ_BYTES_W-1:0] hs_bytes_q,
    // Size fields of the request at up in this cycle
    input  logic        [    QOS_AXLEN_W-1:0] req_len,
    input  logic        [   QOS_AXSIZE_W-1:0] req_size,
    // Admission terms
    output logic                              tok_full,
    output logic                              tok_ge_req,
    // Token register (true count: tok_q less hs_bytes_q when hs_q and bucket_en), for the checker
    output logic signed [          TOK_W-1:0] tok_q
);

  if (TOK_W < QOS_DEPTH_W + 2 + QOS_RATE_FRAC_W) begin : g_bad_tok_w
    $error("bsn_qos_bucket: TOK_W must hold the depth plus one rate step, signed");
  end
  if (QOS_REQ_BYTES_W > QOS_DEPTH_W + 1) begin : g_bad_req_w
    $error("bsn_qos_bucket: a request's bytes must fit the token range");
  end

  // Whole tokens, one bit wider than the integer part of tok_q for the subtraction.
  localparam int unsigned TOK_INT_W = TOK_W - QOS_RATE_FRAC_W + 1;
  // AxSIZE values: one compare per size.
  localparam int unsigned SIZES = 2 ** QOS_AXSIZE_W;

  if (TOK_INT_W < QOS_REQ_BYTES_W + 2 || TOK_INT_W - 2 < SIZES - 1 + QOS_AXLEN_W)
  begin : g_bad_int_w
    $error("bsn_qos_bucket: the whole-token width must hold every request size compare");
  end

  logic signed [    TOK_W-1:0] rate_s;
  logic signed [    TOK_W-1:0] depth_s;
  logic signed [    TOK_W-1:0] sub_s;
  logic signed [    TOK_W-1:0] sum_s;
  logic signed [    TOK_W-1:0] over_s;
  logic signed [    TOK_W-1:0] tok_d;
  logic                        full_q;
  logic                        full_d;
  // Admission compare: whole tokens, the charge in flight, the net count, one result per size
  logic signed [TOK_INT_W-1:0] tok_int;
  logic signed [TOK_INT_W-1:0] chg_int;
  logic signed [TOK_INT_W-1:0] tok_net;
  logic        [    SIZES-1:0] ge_size;

  // Operands in the token format (bytes << QOS_RATE_FRAC_W), all non-negative.
  assign rate_s  = TOK_W'({1'b0, rate});
  assign depth_s = TOK_W'({1'b0, depth, {QOS_RATE_FRAC_W{1'b0}}});
  // Without a bucket nothing is charged, so the tokens stay within range.
  assign sub_s   = (hs_q && bucket_en) ? TOK_W'({1'b0, hs_bytes_q, {QOS_RATE_FRAC_W{1'b0}}}) : '0;

  // Rate added, previous cycle's admission subtracted; over_s >= 0 when the sum reaches depth.
  assign sum_s   = tok_q + rate_s - sub_s;
  assign over_s  = tok_q + rate_s - sub_s - depth_s;

  always_comb begin
    tok_d  = sum_s;
    full_d = 1'b0;
    if (apply) begin
      tok_d  = TOK_W'({1'b0, apply_depth, {QOS_RATE_FRAC_W{1'b0}}});
      full_d = 1'b1;
    end else if (!over_s[TOK_W-1]) begin
      tok_d  = depth_s;
      full_d = 1'b1;
    end
  end

  // After reset the bucket is full at depth zero.
  always_ff @(posedge clk) begin
    if (rst) begin
      tok_q  <= '0;
      full_q <= 1'b1;
    end else begin
      tok_q  <= tok_d;
      full_q <= full_d;
    end
  end

  // full_q means tok_q == depth; with a subtraction outstanding the true count is below it.
  assign tok_full = !bucket_en || (full_q && !hs_q);

  // Whole tokens less the charge in flight: the true count rounded down. The request's bytes
  // are whole, so the true count covers them exactly when this integer does.
  assign tok_int  = TOK_INT_W'(tok_q >>> QOS_RATE_FRAC_W);
  assign chg_int  = (hs_q && bucket_en) ? TOK_INT_W'(hs_bytes_q) : '0;
  assign tok_net  = tok_int - chg_int;

  // tok_net >= (req_len + 1) << z  <=>  (tok_net >> z) > req_len, for tok_net >= 0: one 8-bit
  // compare per size against the bits of tok_net at z, the bits above them meaning >= 256.
  for (genvar z = 0; z < SIZES; z++) begin : g_size
    assign ge_size[z] = (|tok_net[TOK_INT_W-2:z+QOS_AXLEN_W])
                        || (tok_net[z+QOS_AXLEN_W-1:z] > req_len);
  end

  assign tok_ge_req = !tok_net[TOK_INT_W-1] && ge_size[req_size];

endmodule
