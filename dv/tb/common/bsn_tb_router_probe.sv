// bsn_tb_router_probe: bound into every bsn_router (bsn_tb_router_probe_bind.sv); reports to
// the recorder (bsn_tb_router_rec) every flit on every input and output link and every credit
// returned on an output link, with a cycle count local to this router, and its link activity
// to bsn_tb_router_act. Nothing is reported
// before the first reset; a reset drops the router's state in the recorder. Only reads links and
// the router's position straps.
module bsn_tb_router_probe
  import bsn_pkg::*;
  import bsn_tb_router_pkg::*;
#(
    parameter int unsigned MESH_X       = 4,
    parameter int unsigned MESH_Y       = 4,
    parameter int unsigned VC_DEPTH     = 4,
    parameter int unsigned SA_AGE_BOUND = 16
) (
    // Clock and synchronous reset of the router
    input logic          clk,
    input logic          rst,
    // Position of the router (its straps)
    input coord_t        tile_x,
    input coord_t        tile_y,
    // Router input links (index = port_e), read only
          bsn_link_if.rx in_link [NUM_PORTS],
    // Router output links (index = port_e), read only
          bsn_link_if.tx out_link[NUM_PORTS]
);
  longint cycle;
  bit     reset_seen;
  int     pos_x;
  int     pos_y;

  assign pos_x = int'(tile_x);
  assign pos_y = int'(tile_y);

  initial begin
    bsn_tb_router_rec rec;
    cycle        = 0;
    reset_seen   = 1'b0;
    rec          = bsn_tb_router_rec::get();
    rec.mesh_x   = MESH_X;
    rec.mesh_y   = MESH_Y;
    rec.vc_depth = VC_DEPTH;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      reset_seen <= 1'b1;
      bsn_tb_router_rec::get().reset_router(pos_y * int'(MESH_X) + pos_x);
      bsn_tb_router_act::get().reset_router(pos_y * int'(MESH_X) + pos_x);
    end
  end

  // Link activity for the clock-gating tests: any flit or credit on any port of this router.
  logic [NUM_PORTS-1:0] port_act;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_act
    assign port_act[p] = in_link[p].valid || out_link[p].valid || in_link[p].crd_valid ||
        out_link[p].crd_valid;
  end
  always @(posedge clk) begin
    if (!rst && reset_seen && (|port_act))
      bsn_tb_router_act::get().touch(pos_y * int'(MESH_X) + pos_x, $time);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    always @(posedge clk) begin
      if (!rst && reset_seen) begin
        if (in_link[p].valid)
          bsn_tb_router_rec::get().on_in(pos_y * int'(MESH_X) + pos_x, p, int'(in_link[p].vc),
                                         flit_is_head(in_link[p].ftype),
                                         in_link[p].data[bsn_tb_router_rec::KEY_W-1:0], cycle);
        if (out_link[p].valid)
          bsn_tb_router_rec::get().on_out(pos_x, pos_y, p, int'(out_link[p].vc), flit_is_head(
                                          out_link[p].ftype), flit_is_tail(out_link[p].ftype),
                                          out_link[p].data[bsn_tb_router_rec::KEY_W-1:0], cycle,
                                          SA_AGE_BOUND);
        if (out_link[p].crd_valid)
          bsn_tb_router_rec::get().on_crd(pos_y * int'(MESH_X) + pos_x, p, int'(out_link[p].crd_vc),
                                          cycle);
      end
    end
  end

endmodule
