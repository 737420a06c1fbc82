// bsn_qos_bucket: token bucket of one direction of the QoS regulator.
// Function: tokens in bytes with QOS_RATE_FRAC_W fractional bits, signed. Every cycle the rate
// is added and the sum is limited to the depth; an admitted request subtracts its bytes. The
// subtraction is taken one cycle after the address handshake, from the gate's registered byte
// count (hs_q, hs_bytes_q), so that no input port feeds the adder: tok_q then exceeds the true
// token count by the bytes of the previous cycle's handshake. The admission terms are only
// given while no subtraction is outstanding, so they always see the true count: a handshake is
// followed by a new request, which is not a candidate yet in that cycle, and tok_full is masked.
// Timing: one three-operand add and one four-operand compare (sign of the sum less the depth)
// side by side, then a 2:1 multiplexer; the admission compares are register to register.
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
    // Candidate request's bytes (valid only while no subtraction is outstanding)
    input  logic        [QOS_REQ_BYTES_W-1:0] cand_bytes,
    // Admission terms
    output logic                              tok_full,
    output logic                              tok_ge_cand,
    // Token register (true count: tok_q less hs_bytes_q when hs_q and bucket_en), for the checker
    output logic signed [          TOK_W-1:0] tok_q
);

  if (TOK_W < QOS_DEPTH_W + 2 + QOS_RATE_FRAC_W) begin : g_bad_tok_w
    $error("bsn_qos_bucket: TOK_W must hold the depth plus one rate step, signed");
  end
  if (QOS_REQ_BYTES_W > QOS_DEPTH_W + 1) begin : g_bad_req_w
    $error("bsn_qos_bucket: a request's bytes must fit the token range");
  end

  logic signed [TOK_W-1:0] rate_s;
  logic signed [TOK_W-1:0] depth_s;
  logic signed [TOK_W-1:0] sub_s;
  logic signed [TOK_W-1:0] cand_s;
  logic signed [TOK_W-1:0] sum_s;
  logic signed [TOK_W-1:0] over_s;
  logic signed [TOK_W-1:0] tok_d;
  logic                    full_q;
  logic                    full_d;

  // Operands in the token format (bytes << QOS_RATE_FRAC_W), all non-negative.
  assign rate_s  = TOK_W'({1'b0, rate});
  assign depth_s = TOK_W'({1'b0, depth, {QOS_RATE_FRAC_W{1'b0}}});
  // Without a bucket nothing is charged, so the tokens stay within range.
  assign sub_s   = (hs_q && bucket_en) ? TOK_W'({1'b0, hs_bytes_q, {QOS_RATE_FRAC_W{1'b0}}}) : '0;
  assign cand_s  = TOK_W'({1'b0, cand_bytes, {QOS_RATE_FRAC_W{1'b0}}});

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
  assign tok_full    = !bucket_en || (full_q && !hs_q);
  assign tok_ge_cand = tok_q >= cand_s;

endmodule
