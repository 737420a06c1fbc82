// bsn_vc_alloc: separable input-first VC allocator of the router.
// Function: stage 1, per input VC, a NUM_VCS:1 bsn_arb_prio picks one output VC among its
// candidates at its requested port that are free, with the priority vector of the centralized
// priority manager (bsn_vc_prio_mgr). Stage 2, per output VC, a round-robin bsn_arb_rr over the
// input VCs whose stage-1 pick it is; each second-stage arbiter spans only the input VCs that the
// candidate filter can ever send to that output VC (vc_may_request). A stage-2 grant is final:
// the output VC is allocated at the end of the cycle (ovc_alloc) and the input VC becomes ACTIVE
// with it.
// Latency: combinational from registered inputs (request state, candidate masks, output VC
// state, registered priorities) to the grants; the round-robin pointers move on the clock edge.
// Handshakes: at most one grant per output VC and one per input VC per cycle; a grant only on a
// free output VC of a built port.
module bsn_vc_alloc
  import bsn_pkg::*;
  import bsn_router_pkg::*;
(
    // Clock and synchronous reset
    input  logic                 clk,
    input  logic                 rst,
    // Requests per input VC (index port * NUM_VCS + vc)
    input  logic [ NUM_IVCS-1:0] req,                   // head requests VA
    input  logic [NUM_PORTS-1:0] req_port [ NUM_IVCS],  // its selected output port (one-hot)
    input  logic [  NUM_VCS-1:0] cand     [ NUM_IVCS],  // candidate output VCs at that port
    input  logic [  NUM_VCS-1:0] prio     [ NUM_IVCS],  // stage-1 priority (one-hot)
    // Output VC state, per output port
    input  logic [  NUM_VCS-1:0] ovc_free [NUM_PORTS],  // output VC free (and port built)
    // Stage-1 result: the input VC has a free candidate (the speculative switch request)
    output logic [ NUM_IVCS-1:0] req_valid,
    output logic [  NUM_VCS-1:0] pick     [ NUM_IVCS],  // its stage-1 pick (one-hot)
    // Final grants
    output logic [ NUM_IVCS-1:0] gnt,                   // input VC granted its pick
    output logic [  NUM_VCS-1:0] ovc_alloc[NUM_PORTS]   // output VC allocated this cycle
);

  // Stage 1: one pick per input VC among its free candidates.
  for (genvar k = 0; k < NUM_IVCS; k++) begin : g_s1
    logic [NUM_VCS-1:0] free_at_port;
    logic [NUM_VCS-1:0] avail;

    always_comb begin
      free_at_port = '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (req_port[k][p]) begin
          free_at_port = free_at_port | ovc_free[p];
        end
      end
    end

    assign avail        = req[k] ? (cand[k] & free_at_port) : '0;
    assign req_valid[k] = |avail;

    bsn_arb_prio #(
        .N(NUM_VCS)
    ) u_arb (
        .req (avail),
        .prio(prio[k]),
        .gnt (pick[k])
    );
  end

  // Stage 2: per output VC, round robin over the input VCs that picked it.
  logic [NUM_IVCS-1:0] hit[NUM_PORTS][NUM_VCS];

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    for (genvar w = 0; w < NUM_VCS; w++) begin : g_ovc
      localparam int unsigned NumReq = vc_requesters(vc_t'(w));

      logic [NumReq-1:0] s2_req;
      logic [NumReq-1:0] s2_gnt;

      for (genvar j = 0; j < NumReq; j++) begin : g_req
        localparam int unsigned K = vc_requester(vc_t'(w), j);
        assign s2_req[j] = pick[K][w] && req_port[K][o];
      end

      bsn_arb_rr #(
          .N(NumReq)
      ) u_arb (
          .clk   (clk),
          .rst   (rst),
          .req   (s2_req),
          .update(1'b1),
          .gnt   (s2_gnt)
      );

      assign ovc_alloc[o][w] = |s2_gnt;

      for (genvar k = 0; k < NUM_IVCS; k++) begin : g_hit
        localparam bit MayRequest = vc_may_request(k, vc_t'(w));
        localparam int unsigned Pos = vc_requester_pos(vc_t'(w), k);
        if (MayRequest) begin : g_may
          assign hit[o][w][k] = s2_gnt[Pos];
        end else begin : g_none
          assign hit[o][w][k] = 1'b0;
        end
      end
    end
  end

  // An input VC is granted when the output VC it picked granted it.
  for (genvar k = 0; k < NUM_IVCS; k++) begin : g_gnt
    logic [NUM_PORTS*NUM_VCS-1:0] hits;

    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_hit_o
      for (genvar w = 0; w < NUM_VCS; w++) begin : g_hit_w
        assign hits[o*NUM_VCS+w] = hit[o][w][k];
      end
    end

    assign gnt[k] = |hits;
  end

endmodule
