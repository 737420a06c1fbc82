// Bound checker of bsn_inv_ni (bound into every instance by bsn_inv_ni_bind.sv).
// AXI manager: AWVALID and WVALID hold with stable payload until READY; AWID is 0; never a read
// (ARVALID low); at most OUTSTANDING writes handshaken on AW and not yet answered by B; every W
// beat belongs to a handshaken AW, WLAST after AWLEN + 1 beats. Request link: flits only on the
// request VCs, never more credits returned than flits received. Response link: one-flit
// PKT_WR_RSP packets only, on the response VCs, never more than VC_DEPTH uncredited per VC,
// and the output register unchanged while stalled. Valids are never unknown out of reset.
// Checks start after the first reset and are off while rst is high.
module bsn_inv_ni_chk
  import bsn_pkg::*;
#(
    parameter int unsigned FLIT_W      = 128,
    parameter int unsigned VC_DEPTH    = 4,
    parameter int unsigned OUTSTANDING = 4
) (
    input logic                      clk,
    input logic                      rst,
    // Request link
    input logic                      in_valid,
    input vc_t                       in_vc,
    input logic                      in_crd_valid,
    input vc_t                       in_crd_vc,
    // Response link and its stall
    input logic                      out_valid,
    input flit_type_e                out_ftype,
    input vc_t                       out_vc,
    input logic       [  FLIT_W-1:0] out_data,
    input logic                      out_crd_valid,
    input vc_t                       out_crd_vc,
    input logic                      stall,
    // AXI
    input logic                      awid,
    input addr_t                     awaddr,
    input logic       [         7:0] awlen,
    input logic       [         2:0] awsize,
    input logic       [         1:0] awburst,
    input logic       [         3:0] awqos,
    input logic                      awvalid,
    input logic                      awready,
    input logic       [  FLIT_W-1:0] wdata,
    input logic       [FLIT_W/8-1:0] wstrb,
    input logic                      wlast,
    input logic                      wvalid,
    input logic                      wready,
    input logic                      bvalid,
    input logic                      bready,
    input logic                      arvalid
);
  bit reset_seen;
  initial reset_seen = 1'b0;

  int outstanding;  // AW handshakes less B handshakes
  int w_bursts;  // AW handshakes whose W burst has not ended
  int w_beats;  // beats of the current W burst
  int unsigned w_lens[$];  // AWLEN of the handshaken AWs without their WLAST
  int in_held[NUM_VCS];  // request flits received less credits returned
  int out_free[NUM_VCS];  // response-link credits

  always @(posedge clk) begin
    if (rst) begin
      reset_seen  = 1'b1;
      outstanding = 0;
      w_bursts    = 0;
      w_beats     = 0;
      w_lens.delete();
      for (int v = 0; v < NUM_VCS; v++) begin
        in_held[v]  = 0;
        out_free[v] = VC_DEPTH;
      end
    end else if (reset_seen) begin
      if (awvalid && awready) begin
        outstanding++;
        w_lens.push_back(32'(awlen));
        if (outstanding > OUTSTANDING)
          $error("bsn_inv_ni_chk: more than %0d writes outstanding", OUTSTANDING);
      end
      if (bvalid && bready) begin
        outstanding--;
        if (outstanding < 0) $error("bsn_inv_ni_chk: B without an outstanding write");
      end
      if (wvalid && wready) begin
        if (w_lens.size() == 0) begin
          $error("bsn_inv_ni_chk: W beat before its AW");
        end else begin
          if (wlast != (w_beats == int'(w_lens[0]))) begin
            $error("bsn_inv_ni_chk: WLAST not after AWLEN + 1 beats");
          end
          if (wlast) begin
            void'(w_lens.pop_front());
            w_beats = 0;
          end else begin
            w_beats++;
          end
        end
      end
      if (in_valid) in_held[in_vc]++;
      if (in_crd_valid) begin
        in_held[in_crd_vc]--;
        if (in_held[in_crd_vc] < 0) $error("bsn_inv_ni_chk: request credit without a flit");
      end
      if (out_crd_valid) out_free[out_crd_vc]++;
      if (out_valid && !stall) begin
        out_free[out_vc]--;
        if (out_free[out_vc] < 0) $error("bsn_inv_ni_chk: response flit without a credit");
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen); a_aw_stable :
  assert property (awvalid && !awready |-> ##1 awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awqos}
  ))
  else $error("bsn_inv_ni_chk: AW dropped or changed before AWREADY");
  a_w_stable :
  assert property (wvalid && !wready |-> ##1 wvalid && $stable({wdata, wstrb, wlast}))
  else $error("bsn_inv_ni_chk: W dropped or changed before WREADY");
  a_awid :
  assert property (awvalid |-> awid == 1'b0)
  else $error("bsn_inv_ni_chk: AWID not 0");
  a_no_read :
  assert property (!arvalid)
  else $error("bsn_inv_ni_chk: a read on the invalidation port");
  a_in_vc :
  assert property (in_valid |-> in_vc < vc_t'(VCS_PER_VNET))
  else $error("bsn_inv_ni_chk: response-network flit at the invalidation NI");
  a_out_flit :
  assert property (out_valid |-> (out_vc >= vc_t'(VCS_PER_VNET)) && (out_ftype == FLIT_HEAD_TAIL)
      && (out_data[PKT_TYPE_W-1:0] == PKT_WR_RSP))
  else $error("bsn_inv_ni_chk: response flit not a one-flit write response on a response VC");
  a_out_stall :
  assert property (out_valid && stall |-> ##1 out_valid && $stable({out_ftype, out_vc, out_data}))
  else $error("bsn_inv_ni_chk: output register changed while stalled");
  a_valid_known :
  assert property (!$isunknown({awvalid, wvalid, wlast, arvalid, bready, out_valid, in_crd_valid}))
  else $error("bsn_inv_ni_chk: AXI or link valid unknown");

endmodule
