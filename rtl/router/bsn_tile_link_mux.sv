// bsn_tile_link_mux: tile link multiplexer between the local link of a tile (toward the node-bypass
// multiplexer and the router's local port) and the tile's two NIs: the initiator NI and the
// invalidation NI (multicast document, tile link multiplexer).
// Function: ejection by virtual network: request-network flits (VC 0, 1) go to the invalidation
// NI, response-network flits (VC 2, 3) to the initiator NI. Injection: one flit per cycle; when
// both NIs offer a flit the one not served last goes (round-robin per flit) and the other holds
// its flit in its output register (stall, for one cycle). A credit of the injection link goes to
// the NI that sends on its VC (the initiator NI sends requests, the invalidation NI responses).
// Credits of the ejection link: each NI returns at most one per cycle; both in one cycle are
// counted per VC and the link returns one per cycle, round-robin over the VCs with a credit.
// With INV_PORT = 0 (a tile without an invalidation port) the initiator NI's links pass as wires.
// Latency: combinational: no cycle on a flit or a credit unless two credits meet (the second
// waits one cycle or more, at most one per VC per cycle can enter, so a VC owes at most
// VC_DEPTH). Stall is decided from the NIs' output registers and the round-robin register.
// Handshakes: credit-based (bsn_link_if); ini_stall / inv_stall: the NI keeps its output
// register and sends nothing new while high.
module bsn_tile_link_mux
  import bsn_pkg::*;
#(
    parameter int unsigned FLIT_W   = 128,
    parameter int unsigned VC_DEPTH = 4,
    parameter bit          INV_PORT = 1'b1  // 0: no invalidation NI, wires only
) (
    // Clock and synchronous reset (noc_clk)
    input  logic          clk,
    input  logic          rst,
    // Tile local link: flits into the router (credits back), flits out of it (credits to it)
           bsn_link_if.tx rtr_in,
           bsn_link_if.rx rtr_out,
    // Initiator NI: its request flits (credits to it), response flits to it (its credits)
           bsn_link_if.rx ini_out,
           bsn_link_if.tx ini_in,
    output logic          ini_stall,
    // Invalidation NI: its response flits (credits to it), request flits to it (its credits)
           bsn_link_if.rx inv_out,
           bsn_link_if.tx inv_in,
    output logic          inv_stall,
    // Nothing queued here (credits owed to the router)
    output logic          idle
);

  if (VC_DEPTH < 1) begin : g_bad_vc_depth
    $error("bsn_tile_link_mux: VC_DEPTH must be at least 1");
  end
  if ((rtr_in.FLIT_W != FLIT_W) || (rtr_out.FLIT_W != FLIT_W) || (ini_out.FLIT_W != FLIT_W) ||
      (ini_in.FLIT_W != FLIT_W) || (inv_out.FLIT_W != FLIT_W) || (inv_in.FLIT_W != FLIT_W))
  begin : g_bad_flit_w
    $error("bsn_tile_link_mux: link widths differ from FLIT_W");
  end

  function automatic logic is_req_vc(vc_t v);
    return v < vc_t'(VCS_PER_VNET);
  endfunction

  if (!INV_PORT) begin : g_wires
    assign rtr_in.valid      = ini_out.valid;
    assign rtr_in.ftype      = ini_out.ftype;
    assign rtr_in.vc         = ini_out.vc;
    assign rtr_in.data       = ini_out.data;
    assign rtr_in.side       = ini_out.side;
    assign rtr_in.dpar       = ini_out.dpar;
    assign rtr_in.poison     = ini_out.poison;
    assign ini_out.crd_valid = rtr_in.crd_valid;
    assign ini_out.crd_vc    = rtr_in.crd_vc;
    assign ini_in.valid      = rtr_out.valid;
    assign ini_in.ftype      = rtr_out.ftype;
    assign ini_in.vc         = rtr_out.vc;
    assign ini_in.data       = rtr_out.data;
    assign ini_in.side       = rtr_out.side;
    assign ini_in.dpar       = rtr_out.dpar;
    assign ini_in.poison     = rtr_out.poison;
    assign rtr_out.crd_valid = ini_in.crd_valid;
    assign rtr_out.crd_vc    = ini_in.crd_vc;
    assign ini_stall         = 1'b0;
    assign idle              = 1'b1;
    // No invalidation NI: its side is idle.
    assign inv_out.crd_valid = 1'b0;
    assign inv_out.crd_vc    = '0;
    assign inv_in.valid      = 1'b0;
    assign inv_in.ftype      = FLIT_BODY;
    assign inv_in.vc         = '0;
    assign inv_in.data       = '0;
    assign inv_in.side       = '0;
    assign inv_in.dpar       = '0;
    assign inv_in.poison     = '0;
    assign inv_stall         = 1'b0;

    logic unused_inv;
    assign unused_inv = ^{clk, rst, inv_out.valid, inv_out.ftype, inv_out.vc, inv_out.data,
                          inv_out.side, inv_out.dpar, inv_out.poison, inv_in.crd_valid,
                          inv_in.crd_vc};
  end else begin : g_mux
    localparam int unsigned OweW = $clog2(VC_DEPTH + 1);

    // -------------------------------------------------------------------------------------------
    // Injection: round-robin per flit between the two output registers
    // -------------------------------------------------------------------------------------------
    logic inv_turn_q;  // 1: the invalidation NI goes if both offer a flit
    logic both;
    logic sel_inv;

    assign both      = ini_out.valid && inv_out.valid;
    assign sel_inv   = inv_out.valid && (!ini_out.valid || inv_turn_q);
    assign ini_stall = both && sel_inv;
    assign inv_stall = both && !sel_inv;

    always_ff @(posedge clk) begin
      if (rst) begin
        inv_turn_q <= 1'b0;
      end else if (ini_out.valid || inv_out.valid) begin
        inv_turn_q <= !sel_inv;
      end
    end

    assign rtr_in.valid      = ini_out.valid || inv_out.valid;
    assign rtr_in.ftype      = sel_inv ? inv_out.ftype : ini_out.ftype;
    assign rtr_in.vc         = sel_inv ? inv_out.vc : ini_out.vc;
    assign rtr_in.data       = sel_inv ? inv_out.data : ini_out.data;
    assign rtr_in.side       = sel_inv ? inv_out.side : ini_out.side;
    assign rtr_in.dpar       = sel_inv ? inv_out.dpar : ini_out.dpar;
    assign rtr_in.poison     = sel_inv ? inv_out.poison : ini_out.poison;

    // Credits of the injection link: requests are the initiator NI's, responses the other's.
    assign ini_out.crd_valid = rtr_in.crd_valid && is_req_vc(rtr_in.crd_vc);
    assign ini_out.crd_vc    = rtr_in.crd_vc;
    assign inv_out.crd_valid = rtr_in.crd_valid && !is_req_vc(rtr_in.crd_vc);
    assign inv_out.crd_vc    = rtr_in.crd_vc;

    // -------------------------------------------------------------------------------------------
    // Ejection by virtual network
    // -------------------------------------------------------------------------------------------
    assign inv_in.valid      = rtr_out.valid && is_req_vc(rtr_out.vc);
    assign inv_in.ftype      = rtr_out.ftype;
    assign inv_in.vc         = rtr_out.vc;
    assign inv_in.data       = rtr_out.data;
    assign inv_in.side       = rtr_out.side;
    assign inv_in.dpar       = rtr_out.dpar;
    assign inv_in.poison     = rtr_out.poison;
    assign ini_in.valid      = rtr_out.valid && !is_req_vc(rtr_out.vc);
    assign ini_in.ftype      = rtr_out.ftype;
    assign ini_in.vc         = rtr_out.vc;
    assign ini_in.data       = rtr_out.data;
    assign ini_in.side       = rtr_out.side;
    assign ini_in.dpar       = rtr_out.dpar;
    assign ini_in.poison     = rtr_out.poison;

    // -------------------------------------------------------------------------------------------
    // Ejection credits: per VC an owed count; each cycle one VC with an owed or arriving credit
    // returns one (round-robin), so a credit that meets no other passes in its arrival cycle.
    // -------------------------------------------------------------------------------------------
    logic [NUM_VCS-1:0]           crd_arr;
    logic [NUM_VCS-1:0]           crd_req;
    logic [NUM_VCS-1:0]           crd_gnt;
    logic [NUM_VCS-1:0][OweW-1:0] owe_q;
    vc_t                          gnt_vc;

    always_comb begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        crd_arr[v] = (ini_in.crd_valid && (ini_in.crd_vc == vc_t'(v))) ||
                     (inv_in.crd_valid && (inv_in.crd_vc == vc_t'(v)));
        crd_req[v] = crd_arr[v] || (owe_q[v] != '0);
      end
    end

    bsn_arb_rr #(
        .N(NUM_VCS)
    ) u_crd_arb (
        .clk   (clk),
        .rst   (rst),
        .req   (crd_req),
        .update(1'b1),
        .gnt   (crd_gnt)
    );

    // The two NIs return credits of disjoint VCs at a legal receiver (ini: response VCs; inv:
    // request VCs); a credit of each VC arrives at most once per cycle.
    for (genvar v = 0; v < NUM_VCS; v++) begin : g_owe
      always_ff @(posedge clk) begin
        if (rst) begin
          owe_q[v] <= '0;
        end else begin
          owe_q[v] <= owe_q[v] + OweW'(crd_arr[v]) - OweW'(crd_gnt[v]);
        end
      end
    end

    always_comb begin
      gnt_vc = '0;
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        if (crd_gnt[v]) begin
          gnt_vc = vc_t'(v);
        end
      end
    end

    assign rtr_out.crd_valid = (crd_gnt != '0);
    assign rtr_out.crd_vc    = gnt_vc;
    assign idle              = (owe_q == '0);
  end

endmodule
