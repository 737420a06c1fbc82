// bsn_qos_gate: admission gate of one address channel (AR or AW) of the QoS regulator.
// Function: passes the request at up to dn while the regulator admits it (tokens, outstanding
// limit, no pending commit) and holds it on up (AxREADY low) otherwise; rewrites AxQOS (urgency
// level, else override, else the initiator's value). The decision uses registered state only,
// so VALID and READY pass through one AND gate each: up_valid -> dn_valid, dn_ready -> up_ready.
// A request raised on dn stays raised until its handshake whatever the admission state does
// (raised_q), so dn never sees a VALID withdrawn. Every request at up is sampled into a candidate
// register (its byte count), so that the token compare of the next cycle is register to register.
// Latency: none when the admission terms do not need the request's size; one cycle when the
// bucket of the direction is enabled and not full (the candidate cycle).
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
    input  logic                       tok_full,     // bucket full (or no bucket) and settled
    input  logic                       tok_ge_cand,  // tokens cover the candidate's bytes
    input  logic                       outst_ok,     // outstanding count below the limit
    input  logic                       pending,      // a commit is pending: admit nothing new
    // AxQOS rewrite settings of the applied set, and the escalation state of the request
    input  logic                       ovr_en,
    input  logic [    QOS_AXQOS_W-1:0] ovr_qos,
    input  logic                       escalated,
    input  logic [    QOS_AXQOS_W-1:0] urg_qos,
    // Candidate register: the byte count of the request that has been at up since last cycle
    output logic                       cand_valid,
    output logic [QOS_REQ_BYTES_W-1:0] cand_bytes,
    // Status of this cycle
    output logic                       dn_hs,        // address handshake on dn
    output logic                       held,         // request at up held by the regulator
    output logic                       raised,       // dn VALID raised in an earlier cycle
    // The handshake of the previous cycle and its bytes
    output logic                       hs_q,
    output logic [QOS_REQ_BYTES_W-1:0] hs_bytes_q
);

  logic                       raised_q;
  logic                       cand_valid_q;
  logic [QOS_REQ_BYTES_W-1:0] cand_bytes_q;
  logic [QOS_REQ_BYTES_W-1:0] up_bytes;
  logic                       admit;
  logic                       gate_open;

  assign up_bytes  = axi_req_bytes(up_len, up_size);

  // Admission from registered state. A full bucket covers min(bytes, depth) for any request, so
  // it needs no candidate; otherwise the candidate register holds the bytes of the request at up.
  assign admit     = !pending && outst_ok && (tok_full || (cand_valid_q && tok_ge_cand));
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
      raised_q     <= 1'b0;
      cand_valid_q <= 1'b0;
      hs_q         <= 1'b0;
    end else begin
      raised_q     <= dn_valid && !dn_ready;
      // AXI keeps a request at up stable until its handshake: the sample stays valid until then.
      cand_valid_q <= up_valid && !dn_hs;
      hs_q         <= dn_hs;
    end
  end

  always_ff @(posedge clk) begin
    if (up_valid) begin
      cand_bytes_q <= up_bytes;
    end
  end

  always_ff @(posedge clk) begin
    if (dn_hs) begin
      hs_bytes_q <= up_bytes;
    end
  end

  assign cand_valid = cand_valid_q;
  assign cand_bytes = cand_bytes_q;

endmodule
