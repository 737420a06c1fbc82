// Flit monitor of one router, bound into every bsn_router by bsn_router_flit_mon_bind.sv.
// Function: on every rising edge it reports to the per-hop checker (bsn_link_hop_chk) each head
// flit on an input link and on an output link, each flit and each returned credit on an output
// link, with a cycle count local to this monitor (only differences within one router are used).
// While rst is high it resets the checker's state of this router; nothing is reported before
// the first reset. Only reads the links.
module bsn_router_flit_mon
  import bsn_pkg::*;
  import bsn_link_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4,
    parameter int unsigned X      = 0,
    parameter int unsigned Y      = 0,
    parameter int unsigned FLIT_W = 128
) (
    // Clock and synchronous reset of the router
    input logic          clk,
    input logic          rst,
    // Router input links (index = port_e), read only
          bsn_link_if.rx in_link [NUM_PORTS],
    // Router output links (index = port_e), read only
          bsn_link_if.tx out_link[NUM_PORTS]
);

  longint cycle;
  bit     reset_seen;

  initial begin
    cycle      = 0;
    reset_seen = 1'b0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      reset_seen <= 1'b1;
      bsn_link_hop_chk::get().reset_router(X, Y);
    end
  end

  initial begin
    bsn_link_hop_chk hc;
    hc        = bsn_link_hop_chk::get();
    hc.mesh_x = MESH_X;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    always @(posedge clk) begin
      if (!rst && reset_seen) begin
        if (in_link[p].valid && flit_is_head(in_link[p].ftype)) begin
          bsn_link_hop_chk::get().on_in_head(X, Y, port_e'(p), in_link[p].vc,
                                             flit_data_t'(in_link[p].data), cycle);
        end
        if (out_link[p].valid && flit_is_head(out_link[p].ftype)) begin
          bsn_link_hop_chk::get().on_out_head(X, Y, port_e'(p), out_link[p].vc,
                                              flit_data_t'(out_link[p].data), cycle);
        end
        if (out_link[p].valid) begin
          bsn_link_hop_chk::get().on_out_flit(X, Y, port_e'(p), out_link[p].vc, cycle);
        end
        if (out_link[p].crd_valid) begin
          bsn_link_hop_chk::get().on_out_credit(X, Y, port_e'(p), out_link[p].crd_vc, cycle);
        end
      end
    end
  end

endmodule
