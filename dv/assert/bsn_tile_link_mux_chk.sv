// Bound checker of bsn_tile_link_mux (multicast specification, invalidation port: tile link
// multiplexer), bound by bsn_tile_link_mux_bind.sv.
// Ejection: every flit the router sends on the local link reaches the NI of its virtual network
// (request VCs: the invalidation NI, response VCs: the initiator NI) intact and in order, within
// EJ_LAT_MAX cycles; no other flit reaches an NI. Injection: the link into the router carries
// at most one flit per cycle, always the flit of an NI that is not stalled, and every flit
// offered by an NI that is not stalled; with both NIs offering, exactly one is stalled, the one
// served last (round robin per flit); an NI alone is never stalled; a stalled NI holds its flit
// unchanged into the next cycle. Credits: a credit from the router for a request VC goes to the
// initiator NI, for a response VC to the invalidation NI, in its cycle, and no other; each NI
// returns credits only for the VCs of its network; per VC the credits returned to the router
// never exceed those the NIs returned (at most VC_DEPTH queued), a credit goes to the router in
// every cycle in which one is queued or arrives (one per cycle), so at a quiet point (no NI
// credit for QUIET_CYCLES cycles) none is queued; the router never has more than VC_DEPTH flits
// of a VC uncredited. Checks start after the first reset.
module bsn_tile_link_mux_chk
  import bsn_pkg::*;
#(
    parameter int unsigned FLIT_W   = 128,
    parameter int unsigned VC_DEPTH = 4,
    // Granules (64 bits) of a flit: one data parity and one poison bit each ({poison, dpar})
    parameter int unsigned PAR_N    = 2
) (
    input logic                      clk,
    input logic                      rst,
    // Tile local link into the router (flits) and its credits
    input logic                      rtr_in_valid,
    input flit_type_e                rtr_in_ftype,
    input vc_t                       rtr_in_vc,
    input logic       [  FLIT_W-1:0] rtr_in_data,
    input logic       [FLIT_W/8-1:0] rtr_in_side,
    input logic       [ 2*PAR_N-1:0] rtr_in_prot,
    input logic                      rtr_in_crd_valid,
    input vc_t                       rtr_in_crd_vc,
    // Tile local link out of the router (flits) and the credits returned to it
    input logic                      rtr_out_valid,
    input flit_type_e                rtr_out_ftype,
    input vc_t                       rtr_out_vc,
    input logic       [  FLIT_W-1:0] rtr_out_data,
    input logic       [FLIT_W/8-1:0] rtr_out_side,
    input logic       [ 2*PAR_N-1:0] rtr_out_prot,
    input logic                      rtr_out_crd_valid,
    input vc_t                       rtr_out_crd_vc,
    // Initiator NI: its flits (and credits to it), flits to it (and its credits), its stall
    input logic                      ini_out_valid,
    input flit_type_e                ini_out_ftype,
    input vc_t                       ini_out_vc,
    input logic       [  FLIT_W-1:0] ini_out_data,
    input logic       [FLIT_W/8-1:0] ini_out_side,
    input logic       [ 2*PAR_N-1:0] ini_out_prot,
    input logic                      ini_out_crd_valid,
    input vc_t                       ini_out_crd_vc,
    input logic                      ini_in_valid,
    input flit_type_e                ini_in_ftype,
    input vc_t                       ini_in_vc,
    input logic       [  FLIT_W-1:0] ini_in_data,
    input logic       [FLIT_W/8-1:0] ini_in_side,
    input logic       [ 2*PAR_N-1:0] ini_in_prot,
    input logic                      ini_in_crd_valid,
    input vc_t                       ini_in_crd_vc,
    input logic                      ini_stall,
    // Invalidation NI: the same
    input logic                      inv_out_valid,
    input flit_type_e                inv_out_ftype,
    input vc_t                       inv_out_vc,
    input logic       [  FLIT_W-1:0] inv_out_data,
    input logic       [FLIT_W/8-1:0] inv_out_side,
    input logic       [ 2*PAR_N-1:0] inv_out_prot,
    input logic                      inv_out_crd_valid,
    input vc_t                       inv_out_crd_vc,
    input logic                      inv_in_valid,
    input flit_type_e                inv_in_ftype,
    input vc_t                       inv_in_vc,
    input logic       [  FLIT_W-1:0] inv_in_data,
    input logic       [FLIT_W/8-1:0] inv_in_side,
    input logic       [ 2*PAR_N-1:0] inv_in_prot,
    input logic                      inv_in_crd_valid,
    input vc_t                       inv_in_crd_vc,
    input logic                      inv_stall
);

  localparam int unsigned EJ_LAT_MAX = 2;  // flits of one NI waiting in the multiplexer
  // Cycles without a credit from the NIs that make a quiet point: every queued credit is out.
  localparam int unsigned QUIET_CYCLES = NUM_VCS * VC_DEPTH + 1;
  localparam int unsigned FlitW = 2 + $bits(vc_t) + FLIT_W + FLIT_W / 8 + 2 * PAR_N;
  localparam int unsigned CntW = $clog2(VC_DEPTH + 2) + 1;

  typedef logic [FlitW-1:0] flit_t;

  function automatic logic is_req(vc_t v);
    return v < vc_t'(VCS_PER_VNET);
  endfunction

  bit reset_seen;
  initial reset_seen = 1'b0;

  flit_t rtr_in_f;
  flit_t rtr_out_f;
  flit_t ini_out_f;
  flit_t ini_in_f;
  flit_t inv_out_f;
  flit_t inv_in_f;
  assign rtr_in_f  = {rtr_in_ftype, rtr_in_vc, rtr_in_data, rtr_in_side, rtr_in_prot};
  assign rtr_out_f = {rtr_out_ftype, rtr_out_vc, rtr_out_data, rtr_out_side, rtr_out_prot};
  assign ini_out_f = {ini_out_ftype, ini_out_vc, ini_out_data, ini_out_side, ini_out_prot};
  assign ini_in_f  = {ini_in_ftype, ini_in_vc, ini_in_data, ini_in_side, ini_in_prot};
  assign inv_out_f = {inv_out_ftype, inv_out_vc, inv_out_data, inv_out_side, inv_out_prot};
  assign inv_in_f  = {inv_in_ftype, inv_in_vc, inv_in_data, inv_in_side, inv_in_prot};

  // Ejection reference: per NI (0: initiator, 1: invalidation) the flits sent by the router and
  // not yet seen at it; a flit may reach its NI in the cycle it leaves the router.
  flit_t                 ej_q         [2] [EJ_LAT_MAX];
  logic  [1:0][CntW-1:0] ej_cnt;
  logic  [1:0]           ej_push;
  logic  [1:0]           ej_pop;
  logic  [1:0]           ej_exp_valid;
  flit_t                 ej_exp       [2];
  logic  [1:0]           ej_got;
  flit_t                 ej_got_f     [2];

  assign ej_push[0]  = rtr_out_valid && !is_req(rtr_out_vc);
  assign ej_push[1]  = rtr_out_valid && is_req(rtr_out_vc);
  assign ej_got[0]   = ini_in_valid;
  assign ej_got[1]   = inv_in_valid;
  assign ej_got_f[0] = ini_in_f;
  assign ej_got_f[1] = inv_in_f;

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      ej_exp_valid[n] = (ej_cnt[n] != '0) || ej_push[n];
      ej_exp[n]       = (ej_cnt[n] != '0) ? ej_q[n][0] : rtr_out_f;
      ej_pop[n]       = ej_got[n];
    end
  end

  // Injection: the NI served last (0: initiator, 1: invalidation).
  logic                          last_inv;

  // Credits of the ejection link: per VC taken by the NIs and not yet returned to the router,
  // and flits sent by the router and not yet credited back to it.
  logic  [NUM_VCS-1:0][CntW-1:0] owed;
  logic  [NUM_VCS-1:0][CntW-1:0] out_flits;
  logic  [NUM_VCS-1:0]           ni_crd;
  // Cycles since an NI last returned a credit (saturating): a quiet point after QUIET_CYCLES.
  logic  [        7:0]           crd_quiet;
  flit_t                         ini_out_q;
  flit_t                         inv_out_q;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      ni_crd[v] = (ini_in_crd_valid && (ini_in_crd_vc == vc_t'(v))) ||
          (inv_in_crd_valid && (inv_in_crd_vc == vc_t'(v)));
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
      ej_cnt     <= '0;
      last_inv   <= 1'b0;
      owed       <= '0;
      out_flits  <= '0;
      crd_quiet  <= '0;
    end else begin
      for (int n = 0; n < 2; n++) begin
        flit_t q [EJ_LAT_MAX];
        int    c;
        q = ej_q[n];
        c = int'(ej_cnt[n]);
        if (ej_push[n] && c < int'(EJ_LAT_MAX)) begin
          q[c] = rtr_out_f;
          c++;
        end
        if (ej_pop[n] && c > 0) begin
          for (int k = 0; k + 1 < EJ_LAT_MAX; k++) q[k] = q[k+1];
          c--;
        end
        ej_q[n]   <= q;
        ej_cnt[n] <= CntW'(c);
      end
      if (rtr_in_valid) last_inv <= !ini_out_valid || ini_stall;
      for (int v = 0; v < NUM_VCS; v++) begin
        logic ret;
        logic sent;
        ret  = rtr_out_crd_valid && (rtr_out_crd_vc == vc_t'(v));
        sent = rtr_out_valid && (rtr_out_vc == vc_t'(v));
        owed[v]      <= owed[v] + CntW'(ni_crd[v]) - CntW'(ret);
        out_flits[v] <= out_flits[v] + CntW'(sent) - CntW'(ret);
      end
      crd_quiet <= (ni_crd != '0) ? '0 : ((crd_quiet == '1) ? crd_quiet : crd_quiet + 1'b1);
      ini_out_q <= ini_out_f;
      inv_out_q <= inv_out_f;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen);

  // Ejection by virtual network, intact and in order.
  for (genvar n = 0; n < 2; n++) begin : g_ej
    a_ej_expected :
    assert property (ej_got[n] |-> ej_exp_valid[n] && (ej_got_f[n] == ej_exp[n]))
    else $error("bsn_tile_link_mux_chk: NI %0d got a flit the router did not send it next", n);
    a_ej_bound :
    assert property (ej_cnt[n] <= CntW'(EJ_LAT_MAX))
    else $error("bsn_tile_link_mux_chk: flits for NI %0d held past %0d", n, EJ_LAT_MAX);
    a_ej_late :
    assert property (ej_cnt[n] == CntW'(EJ_LAT_MAX) |-> ej_got[n])
    else $error("bsn_tile_link_mux_chk: a flit for NI %0d not delivered in time", n);
  end

  // Injection: one flit, from an NI that is served.
  a_inj_from_ni :
  assert property (rtr_in_valid |->
      (ini_out_valid && !ini_stall && (rtr_in_f == ini_out_f)) ||
      (inv_out_valid && !inv_stall && (rtr_in_f == inv_out_f)))
  else $error("bsn_tile_link_mux_chk: flit into the router from no served NI");
  a_inj_none :
  assert property (!ini_out_valid && !inv_out_valid |-> !rtr_in_valid)
  else $error("bsn_tile_link_mux_chk: flit into the router with no NI offering one");
  a_inj_ini_served :
  assert property (ini_out_valid && !ini_stall |-> rtr_in_valid && (rtr_in_f == ini_out_f))
  else $error("bsn_tile_link_mux_chk: the initiator NI's flit, not stalled, was not sent");
  a_inj_inv_served :
  assert property (inv_out_valid && !inv_stall |-> rtr_in_valid && (rtr_in_f == inv_out_f))
  else $error("bsn_tile_link_mux_chk: the invalidation NI's flit, not stalled, was not sent");
  a_inj_one_stalled :
  assert property (ini_out_valid && inv_out_valid |-> ini_stall != inv_stall)
  else $error("bsn_tile_link_mux_chk: both NIs offer a flit and not exactly one is stalled");
  a_inj_ini_alone :
  assert property (ini_out_valid && !inv_out_valid |-> !ini_stall)
  else $error("bsn_tile_link_mux_chk: the initiator NI alone offers a flit and is stalled");
  a_inj_inv_alone :
  assert property (inv_out_valid && !ini_out_valid |-> !inv_stall)
  else $error("bsn_tile_link_mux_chk: the invalidation NI alone offers a flit and is stalled");
  a_inj_round_robin :
  assert property (ini_out_valid && inv_out_valid |-> (last_inv ? inv_stall : ini_stall))
  else $error("bsn_tile_link_mux_chk: the NI served last served again while the other waits");
  a_ini_hold :
  assert property (ini_out_valid && ini_stall |-> ##1 ini_out_valid && (ini_out_f == ini_out_q))
  else $error("bsn_tile_link_mux_chk: the stalled initiator NI changed its flit");
  a_inv_hold :
  assert property (inv_out_valid && inv_stall |-> ##1 inv_out_valid && (inv_out_f == inv_out_q))
  else $error("bsn_tile_link_mux_chk: the stalled invalidation NI changed its flit");

  // Injection credits go to the NI that sends on the VC, in their cycle.
  a_crd_ini :
  assert property (rtr_in_crd_valid && is_req(
      rtr_in_crd_vc
  ) |-> ini_out_crd_valid && (ini_out_crd_vc == rtr_in_crd_vc) && !inv_out_crd_valid)
  else $error("bsn_tile_link_mux_chk: request-VC credit not passed to the initiator NI");
  a_crd_inv :
  assert property (rtr_in_crd_valid && !is_req(
      rtr_in_crd_vc
  ) |-> inv_out_crd_valid && (inv_out_crd_vc == rtr_in_crd_vc) && !ini_out_crd_valid)
  else $error("bsn_tile_link_mux_chk: response-VC credit not passed to the invalidation NI");
  a_crd_none :
  assert property (!rtr_in_crd_valid |-> !ini_out_crd_valid && !inv_out_crd_valid)
  else $error("bsn_tile_link_mux_chk: credit to an NI without a credit from the router");

  // Ejection credits: each NI for its own network; conserved per VC; one per cycle while queued.
  a_ini_crd_vnet :
  assert property (ini_in_crd_valid |-> !is_req(ini_in_crd_vc))
  else $error("bsn_tile_link_mux_chk: the initiator NI returned a request-VC credit");
  a_inv_crd_vnet :
  assert property (inv_in_crd_valid |-> is_req(inv_in_crd_vc))
  else $error("bsn_tile_link_mux_chk: the invalidation NI returned a response-VC credit");
  a_quiet_conserved :
  assert property (crd_quiet >= 8'(QUIET_CYCLES) |-> owed == '0)
  else $error("bsn_tile_link_mux_chk: credits of the NIs not returned to the router");
  a_crd_out_owed :
  assert property (rtr_out_crd_valid |-> (owed[rtr_out_crd_vc] != '0) || ni_crd[rtr_out_crd_vc])
  else $error("bsn_tile_link_mux_chk: credit to the router on a VC the NIs did not return");
  a_crd_out_work :
  assert property ((owed != '0) || (ni_crd != '0) |-> rtr_out_crd_valid)
  else $error("bsn_tile_link_mux_chk: a credit queued and none returned to the router");
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    a_owed_bound :
    assert property (owed[v] <= CntW'(VC_DEPTH))
    else $error("bsn_tile_link_mux_chk: VC %0d owes %0d credits", v, owed[v]);
    a_flits_bound :
    assert property (out_flits[v] <= CntW'(VC_DEPTH))
    else $error("bsn_tile_link_mux_chk: VC %0d %0d flits uncredited", v, out_flits[v]);
  end

  c_inj_contended :
  cover property (ini_out_valid && inv_out_valid);
  c_crd_both :
  cover property (ini_in_crd_valid && inv_in_crd_valid);

endmodule
