// bsn_qos_tok_cmp: token compare of one direction of the QoS regulator.
// Function: tok_ge_req = (tok_net >= (req_len + 1) << req_size) for the whole-token count
// tok_net (signed, a register of bsn_qos_bucket) and the size fields of the request at up: per
// size z, (tok_net >> z) > req_len, as a tree of (greater, equal) merges; req_size selects
// through a tree of 2:1 stages; a negative tok_net gives 0.
// Timing: req_len and req_size come from the port in the cycle of the compare and the result
// reaches dn AxVALID. The module is kept as a level of hierarchy of its own (synthesis attribute
// keep_hierarchy): mapped alone, its trees are its critical paths and stay trees; flattened into
// the regulator, the gate mapping (which sees no port delays) finds slack on them and maps the
// smaller ripple chains.
// Latency: combinational. Handshakes: none.
(* keep_hierarchy *)
module bsn_qos_tok_cmp
  import bsn_qos_pkg::*;
#(
    parameter int unsigned TOK_INT_W = QOS_DEPTH_W + 3
) (
    // Whole tokens less the charge in flight (register of the bucket)
    input  logic signed [   TOK_INT_W-1:0] tok_net_q,
    // Size fields of the request at up in this cycle
    input  logic        [ QOS_AXLEN_W-1:0] req_len,
    input  logic        [QOS_AXSIZE_W-1:0] req_size,
    // The tokens cover the request's bytes
    output logic                           tok_ge_req
);

  // AxSIZE values: one compare per size.
  localparam int unsigned SIZES = 2 ** QOS_AXSIZE_W;

  if (QOS_AXLEN_W != 8 || QOS_AXSIZE_W != 3) begin : g_bad_len_w
    $error("bsn_qos_tok_cmp: the compare and select trees are built for AxLEN 8, AxSIZE 3 bits");
  end
  if (TOK_INT_W - 2 < SIZES - 1 + QOS_AXLEN_W) begin : g_bad_int_w
    $error("bsn_qos_tok_cmp: the whole-token width must hold every request size compare");
  end

  logic [  SIZES-1:0] len_lt_thr;
  logic [  SIZES-1:0] ge_size;
  logic [SIZES/2-1:0] ge_sel_1;
  logic [SIZES/4-1:0] ge_sel_2;
  logic               ge_sel_3;

  // tok_net >= (req_len + 1) << z  <=>  (tok_net >> z) > req_len, for tok_net >= 0: per size z
  // the 8 bits of tok_net at z (thr) against req_len, the bits above them meaning >= 256, then
  // req_size selects. req_len and req_size arrive from the port in the cycle of the compare and
  // the result reaches dn AxVALID, so the compare is a tree: per bit (greater, equal), then
  // three levels that merge neighbouring groups, high over low; the select is a tree of 2:1
  // stages on req_size.
  for (genvar z = 0; z < SIZES; z++) begin : g_size
    logic [  QOS_AXLEN_W-1:0] thr;
    logic [  QOS_AXLEN_W-1:0] gt_0;
    logic [  QOS_AXLEN_W-1:0] eq_0;
    logic [QOS_AXLEN_W/2-1:0] gt_1;
    logic [QOS_AXLEN_W/2-1:0] eq_1;
    logic [QOS_AXLEN_W/4-1:0] gt_2;
    logic                     eq_2_hi;
    logic                     gt_3;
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
