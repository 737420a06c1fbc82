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
// side by side, then a 2:1 multiplexer, then the whole-byte subtraction into tok_net_q. Compare:
// from tok_net_q, per size an 8-bit compare with req_len and a select on req_size, both
// trees of kept nets (no carry chain); no adder between a register or a port and admission.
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
  logic        [    SIZES-1:0] len_lt_thr;
  logic        [    SIZES-1:0] ge_size;
  // Select tree on req_size, kept nets (see the compare below)
  (* keep *)logic        [  SIZES/2-1:0] ge_sel_1;
  (* keep *)logic        [  SIZES/4-1:0] ge_sel_2;
  (* keep *)logic                        ge_sel_3;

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

  // tok_net >= (req_len + 1) << z  <=>  (tok_net >> z) > req_len, for tok_net >= 0: per size z
  // the 8 bits of tok_net at z (thr) against req_len, the bits above them meaning >= 256, then
  // req_size selects. req_len and req_size arrive from the port in the cycle of the compare and
  // the result reaches dn AxVALID, so the compare is a tree: per bit (greater, equal), then
  // three levels that merge neighbouring groups, high over low; the select is a tree of 2:1
  // stages on req_size. Every level is kept as a net of its own (synthesis attribute keep): the
  // gate mapping sees no port delays and, left free, trades the trees for the smaller ripple
  // chains, too slow for the port budgets; with the nets kept it still ripples part of a level.
  for (genvar z = 0; z < SIZES; z++) begin : g_size
    logic [  QOS_AXLEN_W-1:0] thr;
    (* keep *)logic [  QOS_AXLEN_W-1:0] gt_0;
    (* keep *)logic [  QOS_AXLEN_W-1:0] eq_0;
    (* keep *)logic [QOS_AXLEN_W/2-1:0] gt_1;
    (* keep *)logic [QOS_AXLEN_W/2-1:0] eq_1;
    (* keep *)logic [QOS_AXLEN_W/4-1:0] gt_2;
    (* keep *)logic                     eq_2_hi;
    (* keep *)logic                     gt_3;
    logic                     unused_eq;

    assign thr  = tok_net_q[z+QOS_AXLEN_W-1:z];
    assign gt_0 = thr & ~req_len;
    assign eq_0 = thr ~^ req_len;
    for (genvar i = 0; i < QOS_AXLEN_W / 2; i++) begin : g_lvl_1
      assign gt_1[i] = gt_0[2*i+1] || (eq_0[2*i+1] && gt_0[2*i]);
      assign eq_1[i] = eq_0[2*i+1] && eq_0[2*i];
    end
    for (genvar i = 0; i < QOS_AXLEN_W / 4; i++) begin : g_lvl_2
      assign gt_2[i] = gt_1[2*i+1] || (eq_1[2*i+1] && gt_1[2*i]);
    end
    assign eq_2_hi       = eq_1[3] && eq_1[2];
    assign gt_3          = gt_2[1] || (eq_2_hi && gt_2[0]);
    // The equal flags of the lowest group of each level take part in no merge.
    assign unused_eq     = ^{eq_0[0], eq_1[0]};
    assign len_lt_thr[z] = gt_3;
    assign ge_size[z]    = (|tok_net_q[TOK_INT_W-2:z+QOS_AXLEN_W]) || len_lt_thr[z];
  end

  for (genvar i = 0; i < SIZES / 2; i++) begin : g_sel_1
    assign ge_sel_1[i] = req_size[0] ? ge_size[2*i+1] : ge_size[2*i];
  end
  for (genvar i = 0; i < SIZES / 4; i++) begin : g_sel_2
    assign ge_sel_2[i] = req_size[1] ? ge_sel_1[2*i+1] : ge_sel_1[2*i];
  end
  assign ge_sel_3   = req_size[2] ? ge_sel_2[1] : ge_sel_2[0];

  assign tok_ge_req = !tok_net_q[TOK_INT_W-1] && ge_sel_3;

endmodule
