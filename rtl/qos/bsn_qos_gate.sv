// bsn_qos_gate: admission gate of one address channel (AR or AW) of the QoS regulator.
// Function: passes the request at up to dn while the regulator admits it (tokens, outstanding
// limit, no pending commit) and holds it on up (AxREADY low) otherwise; rewrites AxQOS (urgency
// level, else override, else the initiator's value). The terms are registers, apart from the
// token compare, which takes AxLEN and AxSIZE of the request at up in the same cycle; VALID and
// READY then pass through one AND gate each: up_valid -> dn_valid, dn_ready -> up_ready.
// A request raised on dn stays raised until its handshake whatever the admission state does
// (raised_q), so dn never sees a VALID withdrawn.
// Latency: none; a request whose terms hold passes in the cycle it arrives, one per cycle.
// Handshakes: up and dn AXI valid/ready; dn_hs is the address handshake on dn (equal to the
// one on up). hs_q and hs_bytes_q report that handshake and its bytes one cycle later.
module bsn_qos_gate
  import bsn_qos_pkg::*;
(
    // Clock and synchronous reset (agent domain)
    input  logic                       clk,
    input  logic                       rst,
    // Request at up: valid, ready, size fields and AxQOS
    input  logic                       up_valid,
    output logic                       up_ready,
    input  logic [                7:0] up_len,
    input  logic [                2:0] up_size,
    input  logic [    QOS_AXQOS_W-1:0] up_qos,
    // Request toward dn: valid, ready and the rewritten AxQOS
    output logic                       dn_valid,
    input  logic                       dn_ready,
    output logic [    QOS_AXQOS_W-1:0] dn_qos,
    // Admission terms (registered state of the bucket, outstanding counter, commit logic)
    input  logic                       tok_full,    // bucket full (or no bucket) and settled
    input  logic                       tok_ge_req,  // tokens cover the bytes of the request at up
    input  logic                       outst_ok,    // outstanding count below the limit
    input  logic                       pending,     // a commit is pending: admit nothing new
    // AxQOS rewrite settings of the applied set, and the escalation state of the request
    input  logic                       ovr_en,
    input  logic [    QOS_AXQOS_W-1:0] ovr_qos,
    input  logic                       escalated,
    input  logic [    QOS_AXQOS_W-1:0] urg_qos,
    // Status of this cycle
    output logic                       dn_hs,       // address handshake on dn
    output logic                       held,        // request at up held by the regulator
    output logic                       raised,      // dn VALID raised in an earlier cycle
    // The handshake of the previous cycle and its bytes
    output logic                       hs_q,
    output logic [QOS_REQ_BYTES_W-1:0] hs_bytes_q
);

  logic                       raised_q;
  logic [QOS_REQ_BYTES_W-1:0] up_bytes;
  logic                       admit;
  logic                       gate_open;

  assign up_bytes  = axi_req_bytes(up_len, up_size);

  // A full bucket covers min(bytes, depth) for any request; below full the tokens less the
  // request in flight are compared with the bytes of the request at up (bsn_qos_bucket).
  assign admit     = !pending && outst_ok && (tok_full || tok_ge_req);
  // A raised request stays raised: admission state may change (a commit arrives) meanwhile.
  assign gate_open = raised_q || admit;

  assign dn_valid  = up_valid && gate_open;
  assign up_ready  = dn_ready && gate_open;
  assign dn_hs     = dn_valid && dn_ready;
  assign held      = up_valid && !gate_open;
  assign raised    = raised_q;

  // AxQOS: escalation first, then the override, else the initiator's value. Stable while dn_valid
  // is high: escalation only changes while the request is held, the set only at a quiet point.
  always_comb begin
    dn_qos = up_qos;
    if (escalated) begin
      dn_qos = urg_qos;
    end else if (ovr_en) begin
      dn_qos = ovr_qos;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      raised_q <= 1'b0;
      hs_q     <= 1'b0;
    end else begin
      raised_q <= dn_valid && !dn_ready;
      hs_q     <= dn_hs;
    end
  end

  always_ff @(posedge clk) begin
    if (dn_hs) begin
      hs_bytes_q <= up_bytes;
    end
  end

endmodule
