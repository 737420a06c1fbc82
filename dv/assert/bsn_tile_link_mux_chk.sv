// Bound checker of bsn_tile_link_mux (bound into every instance with an invalidation NI by
// bsn_inv_ni_bind.sv).
// Injection: at most one NI stalled, a stall only while both NIs offer a flit, a stalled NI
// offers the same flit in the next cycle and is then served; every offered flit of the served
// NI reaches the router's link unchanged in its cycle. Credits of the injection link go to the
// NI of their virtual network. Ejection: every router flit goes to exactly the NI of its virtual
// network. Ejection credits: per VC the credits the NIs returned less those sent to the router
// (the checker's own count) never fall below zero or rise above VC_DEPTH, and a VC with owed
// credits is served within NUM_VCS cycles.
// Checks start after the first reset and are off while rst is high.
module bsn_tile_link_mux_chk
  import bsn_pkg::*;
#(
    parameter int unsigned FLIT_W   = 128,
    parameter int unsigned VC_DEPTH = 4
) (
    input logic              clk,
    input logic              rst,
    // Router side
    input logic              rtr_in_valid,
    input vc_t               rtr_in_vc,
    input logic [FLIT_W-1:0] rtr_in_data,
    input logic              rtr_in_crd_valid,
    input vc_t               rtr_in_crd_vc,
    input logic              rtr_out_valid,
    input vc_t               rtr_out_vc,
    input logic              rtr_out_crd_valid,
    input vc_t               rtr_out_crd_vc,
    // Initiator NI
    input logic              ini_out_valid,
    input vc_t               ini_out_vc,
    input logic [FLIT_W-1:0] ini_out_data,
    input logic              ini_out_crd_valid,
    input logic              ini_in_valid,
    input logic              ini_in_crd_valid,
    input vc_t               ini_in_crd_vc,
    input logic              ini_stall,
    // Invalidation NI
    input logic              inv_out_valid,
    input vc_t               inv_out_vc,
    input logic [FLIT_W-1:0] inv_out_data,
    input logic              inv_out_crd_valid,
    input logic              inv_in_valid,
    input logic              inv_in_crd_valid,
    input vc_t               inv_in_crd_vc,
    input logic              inv_stall
);
  localparam int unsigned CntW = $clog2(VC_DEPTH + 1) + 1;

  bit started_q;
  initial started_q = 1'b0;
  always @(posedge clk) begin
    if (rst) started_q = 1'b1;
  end

  function automatic logic is_req(vc_t v);
    return v < vc_t'(VCS_PER_VNET);
  endfunction

  // Injection
  a_one_stall :
  assert property (@(posedge clk) disable iff (rst || !started_q) !(ini_stall && inv_stall));
  a_stall_both :
  assert property (@(posedge clk) disable iff (rst || !started_q)
      (ini_stall || inv_stall) |-> (ini_out_valid && inv_out_valid));
  a_ini_stall_held :
  assert property (@(posedge clk) disable iff (rst || !started_q)
      ini_stall |-> ##1 (ini_out_valid && !ini_stall && $stable(
      ini_out_data
  ) && $stable(
      ini_out_vc
  )));
  a_inv_stall_held :
  assert property (@(posedge clk) disable iff (rst || !started_q)
      inv_stall |-> ##1 (inv_out_valid && !inv_stall && $stable(
      inv_out_data
  ) && $stable(
      inv_out_vc
  )));
  a_ini_served :
  assert property (@(posedge clk) disable iff (rst || !started_q)
      (ini_out_valid && !ini_stall) |-> (rtr_in_valid && rtr_in_data == ini_out_data &&
                                         rtr_in_vc == ini_out_vc));
  a_inv_served :
  assert property (@(posedge clk) disable iff (rst || !started_q)
      (inv_out_valid && !inv_stall) |-> (rtr_in_valid && rtr_in_data == inv_out_data &&
                                         rtr_in_vc == inv_out_vc));
  a_link_valid :
  assert property (@(posedge clk) disable iff (rst || !started_q)
      rtr_in_valid |-> (ini_out_valid || inv_out_valid));
  a_inj_crd :
  assert property (@(posedge clk) disable iff (rst || !started_q) rtr_in_crd_valid |-> (is_req(
      rtr_in_crd_vc
  ) ? (ini_out_crd_valid && !inv_out_crd_valid) : (inv_out_crd_valid && !ini_out_crd_valid)));

  // Ejection
  a_eject :
  assert property (@(posedge clk) disable iff (rst || !started_q) rtr_out_valid |-> (is_req(
      rtr_out_vc
  ) ? (inv_in_valid && !ini_in_valid) : (ini_in_valid && !inv_in_valid)));
  a_eject_none :
  assert property (@(posedge clk) disable iff (rst || !started_q)
      !rtr_out_valid |-> (!inv_in_valid && !ini_in_valid));

  // Ejection credits: the checker's own owed count per VC.
  logic [NUM_VCS-1:0][CntW-1:0] owed_q;
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_owed
    logic arrive;
    logic leave;
    assign arrive = (ini_in_crd_valid && ini_in_crd_vc == vc_t'(v)) ||
                    (inv_in_crd_valid && inv_in_crd_vc == vc_t'(v));
    assign leave = rtr_out_crd_valid && rtr_out_crd_vc == vc_t'(v);
    always_ff @(posedge clk) begin
      if (rst) owed_q[v] <= '0;
      else owed_q[v] <= owed_q[v] + CntW'(arrive) - CntW'(leave);
    end
    a_owed_range :
    assert property (@(posedge clk) disable iff (rst || !started_q)
        (32'(owed_q[v]) + 32'(arrive) >= 32'(leave)) &&
        (32'(owed_q[v]) + 32'(arrive) - 32'(leave) <= VC_DEPTH));
    a_owed_served :
    assert property (@(posedge clk) disable iff (rst || !started_q)
        (owed_q[v] != '0) |-> ##[0:NUM_VCS] leave);
  end
  a_two_ni_vcs :
  assert property (@(posedge clk) disable iff (rst || !started_q)
      (ini_in_crd_valid && inv_in_crd_valid) |-> (ini_in_crd_vc != inv_in_crd_vc));

endmodule
