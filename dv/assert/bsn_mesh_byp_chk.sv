// Node-bypass checker of bsn_mesh, bound into every bsn_mesh by bsn_mesh_byp_bind.sv.
// While fault_map[n] is set: no flit and no credit reaches router n on any input (its links are
// held idle, so no flit enters a failed router), and router n sends no flit and returns no
// credit. The fault configuration agrees with the map: on exactly when the map is not empty,
// at most one bit set, and (fx, fy) that bit's router.
// Runs on the mesh's ungated clock, so a failed router with its clock stopped is still watched.
// Checks start after the first reset.
module bsn_mesh_byp_chk
  import bsn_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic     [          MESH_X*MESH_Y-1:0] fault_map,
    input byp_cfg_t                               fault_cfg,
    // index = node * NUM_PORTS + port
    input logic     [MESH_X*MESH_Y*NUM_PORTS-1:0] rtr_in_valid,
    input logic     [MESH_X*MESH_Y*NUM_PORTS-1:0] rtr_in_crd,
    input logic     [MESH_X*MESH_Y*NUM_PORTS-1:0] rtr_out_valid,
    input logic     [MESH_X*MESH_Y*NUM_PORTS-1:0] rtr_out_crd
);
  localparam int unsigned NumNodes = MESH_X * MESH_Y;

  // Checks start after the first reset (the state before it is random) and are off during reset.
  bit reset_seen;
  bit off;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  assign off = rst || !reset_seen;

  for (genvar n = 0; n < NumNodes; n++) begin : g_node
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      a_no_flit_in :
      assert property (@(posedge clk) disable iff (off)
        fault_map[n] |-> !rtr_in_valid[n*NUM_PORTS+p])
      else $error("bsn_mesh_byp_chk: flit into failed router %0d, port %0d", n, p);
      a_no_crd_in :
      assert property (@(posedge clk) disable iff (off) fault_map[n] |-> !rtr_in_crd[n*NUM_PORTS+p])
      else $error("bsn_mesh_byp_chk: credit into failed router %0d, port %0d", n, p);
      a_no_flit_out :
      assert property (@(posedge clk) disable iff (off)
        fault_map[n] |-> !rtr_out_valid[n*NUM_PORTS+p])
      else $error("bsn_mesh_byp_chk: flit out of failed router %0d, port %0d", n, p);
      a_no_crd_out :
      assert property (@(posedge clk) disable iff (off)
        fault_map[n] |-> !rtr_out_crd[n*NUM_PORTS+p])
      else $error("bsn_mesh_byp_chk: credit out of failed router %0d, port %0d", n, p);
    end
    a_cfg_pos :
    assert property (@(posedge clk) disable iff (off)
      fault_map[n] |-> (fault_cfg.on && (fault_cfg.fx == coord_t'(n % MESH_X)) &&
                        (fault_cfg.fy == coord_t'(n / MESH_X))))
    else $error("bsn_mesh_byp_chk: fault configuration does not name failed router %0d", n);
  end

  a_cfg_on :
  assert property (@(posedge clk) disable iff (off) fault_cfg.on == (fault_map != '0))
  else $error("bsn_mesh_byp_chk: fault configuration on/off disagrees with the map");
  a_one_bit :
  assert property (@(posedge clk) disable iff (off) $onehot0(fault_map))
  else $error("bsn_mesh_byp_chk: more than one failed router");

endmodule
