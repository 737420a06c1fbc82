// bsn_sw_alloc: switch allocator of the router (non-speculative and speculative, in parallel).
// Function: the non-speculative allocator serves ACTIVE input VCs with a flit to send: those whose
// output VC has a registered credit, and below them, as the lowest class of both stages, the
// credit-waiting ones, whose grant stands only with the credit of their output VC arriving on
// the link in this cycle (crd_in), on their registered port (ns_port). The speculative one
// serves heads that request VA in this cycle, on their VA port (req_port). Each is separable:
// stage 1 per input port (bsn_sa_in_arb, cooperation priority with the favoured output rotated
// one position per cycle across the input ports), stage 2 per output
// port (bsn_sa_out_arb, QoS level, and for the non-speculative allocator the age lift). Non-
// speculative grants (also a credit-waiting one that is dropped) mask speculative ones per input
// port and per output port; a speculative grant survives only when, in addition, the same VC
// wins VA in this cycle and the output VC that VA picked has a credit, held or arriving. Per
// input VC an age counter counts the consecutive losses of its credit-holding requests
// (saturating at SA_AGE_BOUND, cleared on a grant); at the bound the request is lifted.
// Latency: combinational from registered inputs, the VA result and crd_in to the final grants;
// crd_in enters only after the second stage. Pointers, age counters, rotation change on the edge.
// Handshakes: at most one grant per input port and per output port per cycle; out_gnt_tail
// tells the output unit that the granted flit is a tail.
module bsn_sw_alloc
  import bsn_pkg::*;
  import bsn_router_pkg::*;
#(
    parameter int unsigned SA_AGE_BOUND = 16
) (
    // Clock and synchronous reset
    input  logic                   clk,
    input  logic                   rst,
    // Per input VC (index port * NUM_VCS + vc)
    input  logic [   NUM_IVCS-1:0] ns_ready,                 // ACTIVE, a flit to send
    input  logic [   NUM_IVCS-1:0] req_tail,                 // the flit requested is a tail
    input  vc_t                    out_vc      [ NUM_IVCS],  // its allocated output VC
    input  logic [   NUM_IVCS-1:0] sp_req,                   // head with a VA request
    input  logic [    NUM_VCS-1:0] va_pick     [ NUM_IVCS],  // VA stage-1 pick (one-hot)
    input  logic [   NUM_IVCS-1:0] va_gnt,                   // VA granted this cycle
    input  logic [  NUM_PORTS-1:0] req_port    [ NUM_IVCS],  // output port (one-hot)
    input  logic [  NUM_PORTS-1:0] ns_port     [ NUM_IVCS],  // the same while ACTIVE: a register
    input  logic [QOS_LEVEL_W-1:0] qos         [ NUM_IVCS],  // QoS level of the packet
    // Credit available per output VC (registered), and credit arriving on the link now
    input  logic [    NUM_VCS-1:0] crd_avail   [NUM_PORTS],
    input  logic [    NUM_VCS-1:0] crd_in      [NUM_PORTS],
    // Final grants per input port
    output logic [  NUM_PORTS-1:0] in_gnt,
    output logic [    NUM_VCS-1:0] in_gnt_vc   [NUM_PORTS],  // one-hot, valid with in_gnt
    // Final grants per output port
    output logic [  NUM_PORTS-1:0] out_gnt     [NUM_PORTS],  // one-hot over input ports
    output logic [    NUM_VCS-1:0] out_gnt_ovc [NUM_PORTS],  // output VC of the flit, one-hot
    output logic [  NUM_PORTS-1:0] out_gnt_tail              // the granted flit is a tail
);

  localparam int unsigned AgeW = $clog2(SA_AGE_BOUND + 1);
  localparam logic [AgeW-1:0] AgeMax = AgeW'(SA_AGE_BOUND);

  if (SA_AGE_BOUND < 1) begin : g_bad_age
    $error("bsn_sw_alloc: SA_AGE_BOUND must be at least 1");
  end

  // -------------------------------------------------------------------------------------------
  // Cooperation priority: input port i favours output port i after reset; every cycle input
  // port i takes the favoured output that input port i-1 had.
  // -------------------------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] fav_q[NUM_PORTS];

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_fav
    localparam int unsigned Prev = (i + NUM_PORTS - 1) % NUM_PORTS;
    always_ff @(posedge clk) begin
      if (rst) begin
        fav_q[i] <= NUM_PORTS'(1) << i;
      end else begin
        fav_q[i] <= fav_q[Prev];
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Requests per input VC, and their stage-2 terms decoded ahead of the allocation
  // -------------------------------------------------------------------------------------------
  logic [      NUM_IVCS-1:0] ns_req;
  logic [      NUM_IVCS-1:0] ns_wait;
  logic [      NUM_IVCS-1:0] ns_crd_now;
  logic [      NUM_IVCS-1:0] sp_crd;
  logic [      NUM_IVCS-1:0] lifted;
  logic [          AgeW-1:0] age_q      [NUM_IVCS];
  logic [       NUM_VCS-1:0] ovc_oh     [NUM_IVCS];
  logic [NUM_QOS_LEVELS-1:0] qos_oh     [NUM_IVCS];

  for (genvar k = 0; k < NUM_IVCS; k++) begin : g_ivc
    logic [NUM_VCS-1:0] crd_at_port;
    logic [NUM_VCS-1:0] crd_in_at_port;
    logic [NUM_VCS-1:0] sp_crd_at_port;
    logic [NUM_VCS-1:0] sp_crd_in_at_port;

    // Credits of the output VCs at the packet's port, held and arriving (one-hot AND-OR mux):
    // for a flit of an ACTIVE VC from its registered port (ns_port), for a head from the port
    // it requests VA on.
    always_comb begin
      crd_at_port       = '0;
      crd_in_at_port    = '0;
      sp_crd_at_port    = '0;
      sp_crd_in_at_port = '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (ns_port[k][p]) begin
          crd_at_port    = crd_at_port | crd_avail[p];
          crd_in_at_port = crd_in_at_port | crd_in[p];
        end
        if (req_port[k][p]) begin
          sp_crd_at_port    = sp_crd_at_port | crd_avail[p];
          sp_crd_in_at_port = sp_crd_in_at_port | crd_in[p];
        end
      end
    end

    always_comb begin
      for (int unsigned l = 0; l < NUM_QOS_LEVELS; l++) begin
        qos_oh[k][l] = (qos[k] == QOS_LEVEL_W'(l));
      end
    end

    assign ovc_oh[k]     = vc_onehot(out_vc[k]);
    assign ns_req[k]     = ns_ready[k] && ((crd_at_port & ovc_oh[k]) != '0);
    assign ns_wait[k]    = ns_ready[k] && ((crd_at_port & ovc_oh[k]) == '0);
    assign ns_crd_now[k] = (crd_in_at_port & ovc_oh[k]) != '0;
    assign sp_crd[k]     = ((sp_crd_at_port | sp_crd_in_at_port) & va_pick[k]) != '0;
    assign lifted[k]     = (age_q[k] == AgeMax);
  end

  // -------------------------------------------------------------------------------------------
  // Stage 1 per input port, both allocators
  // -------------------------------------------------------------------------------------------
  logic [  NUM_VCS-1:0] ns_s1_gnt        [NUM_PORTS];
  logic [  NUM_VCS-1:0] sp_s1_gnt        [NUM_PORTS];
  logic [NUM_PORTS-1:0] ns_in_won;
  logic [NUM_PORTS-1:0] sp_in_won;
  logic [NUM_PORTS-1:0] unused_s1_lifted;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
    logic [NUM_PORTS-1:0] vc_port          [NUM_VCS];
    logic [NUM_PORTS-1:0] ns_vc_port       [NUM_VCS];
    logic                 sp_unused_lifted;

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign vc_port[v]    = req_port[i*NUM_VCS+v];
      assign ns_vc_port[v] = ns_port[i*NUM_VCS+v];
    end

    bsn_sa_in_arb #(
        .N   (NUM_VCS),
        .LIFT(1'b1),
        .WAIT(1'b1)
    ) u_ns_arb (
        .clk       (clk),
        .rst       (rst),
        .req       (ns_req[i*NUM_VCS+:NUM_VCS]),
        .req_port  (ns_vc_port),
        .lifted    (lifted[i*NUM_VCS+:NUM_VCS]),
        .req_wait  (ns_wait[i*NUM_VCS+:NUM_VCS]),
        .fav       (fav_q[i]),
        .gnt       (ns_s1_gnt[i]),
        .gnt_lifted(unused_s1_lifted[i]),
        .used      (ns_in_won[i])
    );

    bsn_sa_in_arb #(
        .N   (NUM_VCS),
        .LIFT(1'b0),
        .WAIT(1'b0)
    ) u_sp_arb (
        .clk       (clk),
        .rst       (rst),
        .req       (sp_req[i*NUM_VCS+:NUM_VCS]),
        .req_port  (vc_port),
        .lifted    ('0),
        .req_wait  ('0),
        .fav       (fav_q[i]),
        .gnt       (sp_s1_gnt[i]),
        .gnt_lifted(sp_unused_lifted),
        .used      (sp_in_won[i])
    );

    logic unused_sp_lifted;
    assign unused_sp_lifted = sp_unused_lifted;
  end

  // -------------------------------------------------------------------------------------------
  // Stage 2 per output port, both allocators
  // -------------------------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] ns_out_raw[NUM_PORTS];
  logic [NUM_PORTS-1:0] ns_out_gnt[NUM_PORTS];
  logic [NUM_PORTS-1:0] sp_out_gnt[NUM_PORTS];
  logic [NUM_PORTS-1:0] sp_final  [NUM_PORTS];
  logic [NUM_PORTS-1:0] sp_vc_ok;
  logic [NUM_PORTS-1:0] ns_stand;
  logic [NUM_PORTS-1:0] ns_in_raw;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
    logic [NUM_PORTS-1:0] ns_lvl           [NUM_QOS_LEVELS];
    logic [NUM_PORTS-1:0] ns_lift;
    logic [NUM_PORTS-1:0] ns_wait_o;
    logic [NUM_PORTS-1:0] sp_lvl           [NUM_QOS_LEVELS];
    logic                 ns_unused_lifted;
    logic                 sp_unused_lifted;
    logic                 sp_used;

    // Per input port and level: its stage-1 pick requests this output at that level (one-hot
    // pick ANDed with per-VC terms decoded from registers ahead of the allocation).
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_src
      logic [NUM_VCS-1:0] to_o;
      logic [NUM_VCS-1:0] lift_o;
      logic [NUM_VCS-1:0] hold_o;
      logic [NUM_VCS-1:0] wait_o;

      // Per VC: requests this output, lifted, with a registered credit, credit-waiting.
      for (genvar v = 0; v < NUM_VCS; v++) begin : g_term
        assign to_o[v]   = req_port[i*NUM_VCS+v][o];
        assign hold_o[v] = ns_port[i*NUM_VCS+v][o] && !ns_wait[i*NUM_VCS+v];
        assign lift_o[v] = hold_o[v] && lifted[i*NUM_VCS+v];
        assign wait_o[v] = ns_port[i*NUM_VCS+v][o] && ns_wait[i*NUM_VCS+v];
      end

      for (genvar l = 0; l < NUM_QOS_LEVELS; l++) begin : g_lvl
        logic [NUM_VCS-1:0] at_lvl;
        for (genvar v = 0; v < NUM_VCS; v++) begin : g_bit
          assign at_lvl[v] = qos_oh[i*NUM_VCS+v][l];
        end
        assign ns_lvl[l][i] = (ns_s1_gnt[i] & hold_o & at_lvl & ~lift_o) != '0;
        assign sp_lvl[l][i] = (sp_s1_gnt[i] & to_o & at_lvl) != '0;
      end

      assign ns_lift[i]   = (ns_s1_gnt[i] & lift_o) != '0;
      assign ns_wait_o[i] = (ns_s1_gnt[i] & wait_o) != '0;
    end

    bsn_sa_out_arb #(
        .P   (NUM_PORTS),
        .LIFT(1'b1),
        .WAIT(1'b1)
    ) u_ns_arb (
        .clk       (clk),
        .rst       (rst),
        .req_lvl   (ns_lvl),
        .req_lift  (ns_lift),
        .req_wait  (ns_wait_o),
        .gnt       (ns_out_raw[o]),
        .gnt_lifted(ns_unused_lifted),
        .used      (ns_out_gnt[o] != '0)
    );

    // A credit-waiting grant stands only with its credit arriving (ns_stand of its input).
    assign ns_out_gnt[o] = ns_out_raw[o] & ns_stand;

    bsn_sa_out_arb #(
        .P   (NUM_PORTS),
        .LIFT(1'b0),
        .WAIT(1'b0)
    ) u_sp_arb (
        .clk       (clk),
        .rst       (rst),
        .req_lvl   (sp_lvl),
        .req_lift  ('0),
        .req_wait  ('0),
        .gnt       (sp_out_gnt[o]),
        .gnt_lifted(sp_unused_lifted),
        .used      (sp_used)
    );

    // A speculative grant survives when the output has no non-speculative grant (before the
    // credit check of a credit-waiting one) and its input port has none either (sp_vc_ok), its
    // pick won VA and the VA pick has a credit.
    assign sp_final[o] = (ns_out_raw[o] != '0) ? '0 : (sp_out_gnt[o] & sp_vc_ok);
    assign sp_used     = |sp_final[o];

    logic unused_lifted;
    assign unused_lifted = ns_unused_lifted ^ sp_unused_lifted;
  end

  // Input side of the grant combination.
  logic [  NUM_VCS-1:0] ns_ovc_oh    [NUM_PORTS];
  logic [  NUM_VCS-1:0] sp_ovc_oh    [NUM_PORTS];

  logic [NUM_PORTS-1:0] ns_pick_tail;
  logic [NUM_PORTS-1:0] sp_pick_tail;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_comb
    logic [NUM_PORTS-1:0] ns_hit;
    logic [NUM_PORTS-1:0] sp_hit;
    logic [  NUM_VCS-1:0] sp_ok_vc;

    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_hit
      assign ns_hit[o] = ns_out_raw[o][i];
      assign sp_hit[o] = sp_final[o][i];
    end
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign sp_ok_vc[v] = sp_s1_gnt[i][v] && va_gnt[i*NUM_VCS+v] && sp_crd[i*NUM_VCS+v];
    end

    // The stage-1 pick stands unless it is credit-waiting and its credit does not arrive now.
    assign ns_stand[i] = (ns_s1_gnt[i] & ns_wait[i*NUM_VCS+:NUM_VCS] &
                          ~ns_crd_now[i*NUM_VCS+:NUM_VCS]) == '0;
    assign ns_in_raw[i] = |ns_hit;
    assign ns_in_won[i] = ns_in_raw[i] && ns_stand[i];
    assign sp_vc_ok[i] = !ns_in_raw[i] && (sp_ok_vc != '0);
    assign ns_pick_tail[i] = (ns_s1_gnt[i] & req_tail[i*NUM_VCS+:NUM_VCS]) != '0;
    assign sp_pick_tail[i] = (sp_s1_gnt[i] & req_tail[i*NUM_VCS+:NUM_VCS]) != '0;
    assign sp_in_won[i] = |sp_hit;
    assign in_gnt[i] = ns_in_won[i] || sp_in_won[i];
    assign in_gnt_vc[i] = (ns_in_won[i] ? ns_s1_gnt[i] : '0) | (sp_in_won[i] ? sp_s1_gnt[i] : '0);

    // Output VC of each allocator's pick (one-hot AND-OR mux over the VCs).
    always_comb begin
      ns_ovc_oh[i] = '0;
      sp_ovc_oh[i] = '0;
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        if (ns_s1_gnt[i][v]) begin
          ns_ovc_oh[i] = ns_ovc_oh[i] | ovc_oh[i*NUM_VCS+v];
        end
        if (sp_s1_gnt[i][v]) begin
          sp_ovc_oh[i] = sp_ovc_oh[i] | va_pick[i*NUM_VCS+v];
        end
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out_gnt
    assign out_gnt[o] = ns_out_gnt[o] | sp_final[o];
    assign out_gnt_tail[o] = ((ns_out_gnt[o] & ns_pick_tail) != '0) ||
                             ((sp_final[o] & sp_pick_tail) != '0);

    always_comb begin
      out_gnt_ovc[o] = '0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (ns_out_gnt[o][i]) begin
          out_gnt_ovc[o] = out_gnt_ovc[o] | ns_ovc_oh[i];
        end
        if (sp_final[o][i]) begin
          out_gnt_ovc[o] = out_gnt_ovc[o] | sp_ovc_oh[i];
        end
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Age counters: consecutive non-speculative losses of the next flit of each input VC.
  // -------------------------------------------------------------------------------------------
  for (genvar k = 0; k < NUM_IVCS; k++) begin : g_age
    localparam int unsigned InPort = k / NUM_VCS;
    localparam int unsigned Vc = k % NUM_VCS;

    logic            won;
    logic [AgeW-1:0] age_d;

    assign won = ns_in_won[InPort] && ns_s1_gnt[InPort][Vc];

    always_comb begin
      age_d = age_q[k];
      if (won) begin
        age_d = '0;
      end else if (ns_req[k] && (age_q[k] != AgeMax)) begin
        age_d = age_q[k] + AgeW'(1);
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        age_q[k] <= '0;
      end else begin
        age_q[k] <= age_d;
      end
    end
  end

  logic unused_flags;
  assign unused_flags = ^unused_s1_lifted;

endmodule
