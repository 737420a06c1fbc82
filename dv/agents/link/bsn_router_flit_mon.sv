// Flit monitor of one router, bound into every bsn_router by bsn_router_flit_mon_bind.sv.
// Function: on every rising edge it reports to the per-hop checker (bsn_link_hop_chk) each head
// flit on an input link and on an output link, each flit and each returned credit on an output
// link, with a cycle count local to this monitor (only differences within one router are used).
// It also keeps this router's selection checker (bsn_link_sel_chk): the congestion monitor model
// checked against cong_value every cycle, and the route selection of every adaptive head.
// While rst is high it resets the checkers' state of this router; nothing is reported before
// the first reset. Only reads the links, the congestion ports and the router's position straps
// (read at the first reset, when the selection checker is made).
module bsn_router_flit_mon
  import bsn_pkg::*;
  import bsn_link_pkg::*;
#(
    parameter int unsigned                 MESH_X      = 4,
    parameter int unsigned                 MESH_Y      = 4,
    parameter logic        [NUM_PORTS-1:0] PORTS_BUILT = '1,
    parameter int unsigned                 FLIT_W      = 128,
    parameter int unsigned                 VC_DEPTH    = 4
) (
    // Clock and synchronous reset of the router
    input logic                          clk,
    input logic                          rst,
    // Position of the router (its straps)
    input coord_t                        tile_x,
    input coord_t                        tile_y,
    // Router input links (index = port_e), read only
          bsn_link_if.rx                 in_link   [NUM_PORTS],
    // Router output links (index = port_e), read only
          bsn_link_if.tx                 out_link  [NUM_PORTS],
    // Congestion base input and per-port congestion values of the router, read only
    input cong_t                         cong_base,
    input cong_t         [NUM_PORTS-1:0] cong_value
);

  localparam logic [NUM_PORTS-1:0] PortPresent = PORTS_BUILT;

  longint cycle;
  bit     reset_seen;
  int     pos_x;
  int     pos_y;

  assign pos_x = int'(tile_x);
  assign pos_y = int'(tile_y);

  bsn_link_sel_chk sel;

  // The selection checker needs the position: it is made once the straps have settled (one time
  // step after time zero), or at the first clock edge in reset if that comes earlier.
  function automatic void make_sel();
    bit pr[NUM_PORTS];
    if (sel != null) return;
    for (int p = 0; p < NUM_PORTS; p++) pr[p] = PortPresent[p];
    sel = new(MESH_X, pos_x, pos_y, VC_DEPTH, pr);
    bsn_link_sel_chk::register(sel);
  endfunction

  initial begin
    bsn_link_hop_chk hc;
    cycle        = 0;
    reset_seen   = 1'b0;
    hc           = bsn_link_hop_chk::get();
    hc.mesh_x    = MESH_X;
    hc.mc.mesh_x = MESH_X;
    hc.mc.mesh_y = MESH_Y;
    #1 make_sel();
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      reset_seen <= 1'b1;
      bsn_link_hop_chk::get().reset_router(pos_x, pos_y);
    end
  end

  // Output link values of every port, for the selection checker.
  bit         o_valid [NUM_PORTS];
  link_flit_t o_flit  [NUM_PORTS];
  bit         o_crd   [NUM_PORTS];
  vc_t        o_crd_vc[NUM_PORTS];

  always @(posedge clk) begin
    int cv[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) cv[p] = int'(cong_value[p]);
    if (rst) make_sel();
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
          bsn_link_hop_chk::get().on_in_head(pos_x, pos_y, port_e'(p), in_link[p].vc,
                                             flit_data_t'(in_link[p].data), cycle);
          // A multicast head is a request: no route selection.
          if (!is_mcast_head(flit_data_t'(in_link[p].data))) begin
            sel.on_in_head(port_e'(p), flit_data_t'(in_link[p].data), in_link[p].vc, cycle);
          end
        end
        // Node bypass: nothing from or toward a failed router but on a bypass port.
        if (in_link[p].valid) bsn_link_hop_chk::get().on_in_flit(pos_x, pos_y, port_e'(p));
        if (in_link[p].crd_valid) bsn_link_hop_chk::get().on_in_credit(pos_x, pos_y, port_e'(p));
        if (out_link[p].valid && flit_is_head(out_link[p].ftype)) begin
          bsn_link_hop_chk::get().on_out_head(pos_x, pos_y, port_e'(p), out_link[p].vc,
                                              flit_data_t'(out_link[p].data), cycle);
        end
        if (out_link[p].valid) begin
          bsn_link_hop_chk::get().on_out_flit(pos_x, pos_y, port_e'(p), out_link[p].vc, cycle);
        end
        if (out_link[p].crd_valid) begin
          bsn_link_hop_chk::get().on_out_credit(pos_x, pos_y, port_e'(p), out_link[p].crd_vc,
                                                cycle);
        end
      end
    end
  end

endmodule
