// Flit monitor of one router, bound into every bsn_router by bsn_router_flit_mon_bind.sv.
// Function: on every rising edge it reports to the per-hop checker (bsn_link_hop_chk) each head
// flit on an input link and on an output link, each flit and each returned credit on an output
// link, with a cycle count local to this monitor (only differences within one router are used).
// It also keeps this router's selection checker (bsn_link_sel_chk): the congestion monitor model
// checked against cong_value every cycle, and the route selection of every adaptive head.
// While rst is high it resets the checkers' state of this router; nothing is reported before
// the first reset. Only reads the links and the congestion ports.
module bsn_router_flit_mon
  import bsn_pkg::*;
  import bsn_link_pkg::*;
#(
    parameter int unsigned MESH_X   = 4,
    parameter int unsigned MESH_Y   = 4,
    parameter int unsigned X        = 0,
    parameter int unsigned Y        = 0,
    parameter int unsigned FLIT_W   = 128,
    parameter int unsigned VC_DEPTH = 4
) (
    // Clock and synchronous reset of the router
    input logic                          clk,
    input logic                          rst,
    // Router input links (index = port_e), read only
          bsn_link_if.rx                 in_link   [NUM_PORTS],
    // Router output links (index = port_e), read only
          bsn_link_if.tx                 out_link  [NUM_PORTS],
    // Congestion base input and per-port congestion values of the router, read only
    input cong_t                         cong_base,
    input cong_t         [NUM_PORTS-1:0] cong_value
);

  localparam logic [NUM_PORTS-1:0] PortPresent = {
    X > 0, Y > 0, X + 1 < MESH_X, Y + 1 < MESH_Y, 1'b1
  };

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

  bsn_link_sel_chk sel;

  initial begin
    bsn_link_hop_chk hc;
    bit              pr [NUM_PORTS];
    hc        = bsn_link_hop_chk::get();
    hc.mesh_x = MESH_X;
    for (int p = 0; p < NUM_PORTS; p++) pr[p] = PortPresent[p];
    sel = new(MESH_X, X, Y, VC_DEPTH, pr);
    bsn_link_sel_chk::register(sel);
  end

  // Output link values of every port, for the selection checker.
  bit         o_valid [NUM_PORTS];
  link_flit_t o_flit  [NUM_PORTS];
  bit         o_crd   [NUM_PORTS];
  vc_t        o_crd_vc[NUM_PORTS];

  always @(posedge clk) begin
    int cv[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) cv[p] = int'(cong_value[p]);
    if (reset_seen || rst) begin
      sel.tick(rst, cycle, o_valid, o_flit, o_crd, o_crd_vc, cv, int'(cong_base));
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    always_comb begin
      o_valid[p]      = out_link[p].valid;
      o_flit[p].ftype = out_link[p].ftype;
      o_flit[p].vc    = out_link[p].vc;
      o_flit[p].data  = flit_data_t'(out_link[p].data);
      o_flit[p].side  = '0;
      o_flit[p].cycle = cycle;
      o_crd[p]        = out_link[p].crd_valid;
      o_crd_vc[p]     = out_link[p].crd_vc;
    end

    always @(posedge clk) begin
      if (!rst && reset_seen) begin
        if (in_link[p].valid && flit_is_head(in_link[p].ftype)) begin
          bsn_link_hop_chk::get().on_in_head(X, Y, port_e'(p), in_link[p].vc,
                                             flit_data_t'(in_link[p].data), cycle);
          sel.on_in_head(port_e'(p), flit_data_t'(in_link[p].data), in_link[p].vc, cycle);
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
