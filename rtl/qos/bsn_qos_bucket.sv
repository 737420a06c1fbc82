// bsn_qos_bucket: token bucket of one direction of the QoS regulator.
// Function: tokens in bytes with QOS_RATE_FRAC_W fractional bits, signed. Every cycle the rate
// is added and the sum is limited to the depth; an admitted request subtracts its bytes. The
// subtraction is taken one cycle after the address handshake, from the gate's registered byte
// count (hs_q, hs_bytes_q), so that no input port feeds the adder: tok_q then exceeds the true
// token count by the bytes of the previous cycle's handshake. The true count in whole bytes is
// kept in a register of its own (tok_net_q: the next tok_q rounded down, less this cycle's
// handshake bytes), and the admission compares it with the bytes of the request at up,
// (req_len + 1) << req_size, in the request's own cycle.
// Timing: one three-operand add and one four-operand compare (sign of the sum less the depth)
// side by side, then a 2:1 multiplexer, then the whole-byte subtraction into tok_net_q. The
// compare (bsn_qos_tok_cmp) starts at tok_net_q: no adder between a register or a port and
// the admission.
// Latency: tokens follow the set one cycle after apply (full at the new depth).
// Handshakes: none. tok_full is 1 with the bucket disabled. Kept as a level of hierarchy
// (synthesis attribute keep_hierarchy), so that gate mapping times its arithmetic by itself.
(* keep_hierarchy *)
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
    // Address handshake on dn in this cycle (its bytes from req_len and req_size)
    input  logic                              hs,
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

  if (QOS_AXLEN_W != 8 || QOS_AXSIZE_W != 3) begin : g_bad_len_w
    $error("bsn_qos_bucket: the compare and select trees are built for AxLEN 8, AxSIZE 3 bits");
  end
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
  // True count in whole bytes (registered) and its next value; one compare result per size
  logic signed [TOK_INT_W-1:0] tok_int_d;
  logic signed [TOK_INT_W-1:0] chg_int_d;
  logic signed [TOK_INT_W-1:0] tok_net_d;
  logic signed [TOK_INT_W-1:0] tok_net_q;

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
  assign tok_full  = !bucket_en || (full_q && !hs_q);

  // Whole tokens less the charge in flight, one cycle ahead: tok_q of the next cycle rounded
  // down, less the bytes of this cycle's handshake, which the next cycle's tok_q still holds
  // (charged one cycle later). The request's bytes are whole, so the true count covers them
  // exactly when this integer does. No handshake takes place in an apply cycle (pending admits
  // nothing and no request is raised), so the charge is taken under the bucket_en that holds
  // in both cycles. After reset tok_q is 0 with no charge: 0.
  assign tok_int_d = TOK_INT_W'(tok_d >>> QOS_RATE_FRAC_W);
  assign chg_int_d = TOK_INT_W'(axi_req_bytes(req_len, req_size));
  assign tok_net_d = (hs && bucket_en) ? tok_int_d - chg_int_d : tok_int_d;

  always_ff @(posedge clk) begin
    if (rst) begin
      tok_net_q <= '0;
    end else begin
      tok_net_q <= tok_net_d;
    end
  end

  // tok_net_q >= (req_len + 1) << req_size, for the request at up (its own hierarchy level).
  bsn_qos_tok_cmp #(
      .TOK_INT_W(TOK_INT_W)
  ) u_tok_cmp (
      .tok_net_q (tok_net_q),
      .req_len   (req_len),
      .req_size  (req_size),
      .tok_ge_req(tok_ge_req)
  );

endmodule
