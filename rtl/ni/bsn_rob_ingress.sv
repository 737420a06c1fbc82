// bsn_rob_ingress: network input of the response reorder buffer.
// Function: registers every response flit from the local router, returns its credit, and keeps
// the packet state of each response VC (current slot and index of the next beat), because
// packets of VC 2 and VC 3 interleave flit by flit. It presents, from the input register, either
// one R beat (slot, beat index, RDATA, RRESP) or one write response (slot, BRESP) per cycle.
// Latency: a flit on net_in in cycle t is presented in cycle t+1, and its credit is returned in
// cycle t+1 (registered). The slot and beat index of a data flit entering the register are also
// given in cycle t (nxt_*), so that the bypass check of cycle t+1 is registered. A read response
// header sets the VC state in the cycle it is presented, so its first beat, at the earliest one
// cycle later, finds the state ready.
// Handshakes: none toward the network (no backpressure: the space was reserved at allocation);
// one credit per received flit, at most one per cycle.
// Drops: a response packet whose header is late (its gen differs from its slot's, or its slot
// has expired and was not allocated again) or bad (hdr_bad, with the head flit on net_in) is
// sunk: its credits return, but it presents no beat and no write response. The drop is decided
// when the header is in the input register and held per VC until the next header; an expiry of
// the slot of a packet in progress drops the rest of that packet from the next flit on. A late
// header gives the LATE event (late_valid, late_vc) one cycle later; a bad one gives none.
module bsn_rob_ingress
  import bsn_pkg::*;
#(
    parameter  int unsigned ENTRIES = 64,
    parameter  int unsigned FLIT_W  = 128,
    // Granules (64 bits) of a flit: one data parity and one poison bit each
    localparam int unsigned PAR_N   = bsn_ras_pkg::grans(FLIT_W)
) (
    // Clock and synchronous reset
    input  logic                                clk,
    input  logic                                rst,
    // Response flits from the local router, with the credit return
           bsn_link_if.rx                       net_in,
    // R beat in the input register (written to the data RAM this cycle)
    output logic                                beat_valid,
    output logic          [$clog2(ENTRIES)-1:0] beat_slot,
    output logic          [     BEAT_OFS_W-1:0] beat_idx,
    output logic          [         FLIT_W-1:0] beat_data,
    output logic          [                1:0] beat_resp,
    output logic          [        2*PAR_N-1:0] beat_prot,   // {poison, dpar}, carried
    // R beat entering the input register this cycle (its slot and beat index), for the bypass
    // check of the next cycle
    output logic                                nxt_valid,
    output logic          [$clog2(ENTRIES)-1:0] nxt_slot,
    output logic          [     BEAT_OFS_W-1:0] nxt_idx,
    // Write response in the input register
    output logic                                wrsp_valid,
    output logic          [$clog2(ENTRIES)-1:0] wrsp_slot,
    output logic          [                1:0] wrsp_resp,
    // Header check of the head flit on net_in (1: bad, drop the packet)
    input  logic                                hdr_bad,
    // Slot generations and expiry state (response timeout)
    input  gen_t          [        ENTRIES-1:0] slot_gen,
    input  logic          [        ENTRIES-1:0] slot_exp,
    input  logic          [        ENTRIES-1:0] expire_oh,
    // LATE event: response VC of the dropped late packet
    output logic                                late_valid,
    output vc_t                                 late_vc
);

  localparam int unsigned SlotW = $clog2(ENTRIES);
  // Response VCs are 2 and 3: bit 0 of the VC number selects the packet state.
  localparam int unsigned RspVcs = 2;

  if (FLIT_W < RSP_HDR_USED_W) begin : g_bad_flit_w
    $error("bsn_rob_ingress: FLIT_W must hold a response header (64 bits)");
  end
  if (SlotW > TAG_W) begin : g_bad_entries
    $error("bsn_rob_ingress: ENTRIES must not exceed the tag space");
  end

  // Input register: control is reset, the payload only enabled.
  logic                        in_valid_q;
  flit_type_e                  in_ftype_q;
  logic                        in_vc_q;
  logic       [    FLIT_W-1:0] in_data_q;
  logic       [           1:0] in_resp_q;
  logic       [   2*PAR_N-1:0] in_prot_q;
  logic                        in_bad_q;
  // Credit return register
  logic                        crd_valid_q;
  vc_t                         crd_vc_q;
  // Per response VC packet state
  logic       [     SlotW-1:0] vc_slot_q   [RspVcs];
  logic       [     SlotW-1:0] vc_slot_d   [RspVcs];
  logic       [BEAT_OFS_W-1:0] vc_beat_q   [RspVcs];
  logic       [BEAT_OFS_W-1:0] vc_beat_d   [RspVcs];
  logic       [    RspVcs-1:0] vc_drop_q;
  logic       [    RspVcs-1:0] vc_drop_d;
  // Slot and beat index of the R beat in the input register, registered from the VC state
  logic       [     SlotW-1:0] beat_slot_q;
  logic       [BEAT_OFS_W-1:0] beat_idx_q;
  // Decoded header of the flit in the input register
  rsp_hdr_t                    hdr;
  logic                        in_head;
  logic                        in_rd_head;
  logic       [     SlotW-1:0] hdr_slot;
  logic                        hdr_late;
  logic                        hdr_drop;
  logic                        late_vc_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_valid_q  <= 1'b0;
      crd_valid_q <= 1'b0;
    end else begin
      in_valid_q  <= net_in.valid;
      crd_valid_q <= net_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (net_in.valid) begin
      in_ftype_q <= net_in.ftype;
      in_vc_q    <= net_in.vc[0];
      in_data_q  <= net_in.data;
      in_resp_q  <= net_in.side[SIDE_RESP_LSB+:2];
      in_prot_q  <= {net_in.poison, net_in.dpar};
      in_bad_q   <= hdr_bad;
      crd_vc_q   <= net_in.vc;
    end
  end

  assign net_in.crd_valid = crd_valid_q;
  assign net_in.crd_vc = crd_vc_q;

  // A response header is one flit: bits [63:0] of rsp_hdr_t, the rest never sent.
  assign hdr = rsp_hdr_t'({{(HDR_W - RSP_HDR_USED_W) {1'b0}}, in_data_q[RSP_HDR_USED_W-1:0]});
  assign in_head = in_valid_q && flit_is_head(in_ftype_q);
  assign in_rd_head = in_head && (hdr.rt.pkt_type == PKT_RD_RSP);

  // Late or bad header. The expiry of this cycle counts: its slot no longer takes a response.
  assign hdr_slot = hdr.txn.tag[SlotW-1:0];
  assign hdr_late = (hdr.txn.gen != slot_gen[hdr_slot]) || slot_exp[hdr_slot] ||
                    expire_oh[hdr_slot];
  assign hdr_drop = in_head && (hdr_late || in_bad_q);

  // VC packet state: a read header loads the slot and the beat offset, each data flit of the VC
  // advances the beat index. Flits of one packet are contiguous on their VC, so a data flit
  // always belongs to the last header seen on its VC.
  always_comb begin
    for (int unsigned v = 0; v < RspVcs; v++) begin
      vc_slot_d[v] = vc_slot_q[v];
      vc_beat_d[v] = vc_beat_q[v];
      if (in_valid_q && (in_vc_q == 1'(v))) begin
        if (in_rd_head) begin
          vc_slot_d[v] = hdr.txn.tag[SlotW-1:0];
          vc_beat_d[v] = hdr.beat_ofs;
        end else if (!in_head) begin
          vc_beat_d[v] = vc_beat_q[v] + BEAT_OFS_W'(1);
        end
      end
    end
  end

  // Drop state per VC: set or cleared by each header of the VC; set by the expiry of the slot
  // whose packet is in progress on the VC (its later beats are dropped, the earlier ones were
  // written).
  always_comb begin
    for (int unsigned v = 0; v < RspVcs; v++) begin
      vc_drop_d[v] = vc_drop_q[v] || expire_oh[vc_slot_q[v]];
      if (in_head && (in_vc_q == 1'(v))) begin
        vc_drop_d[v] = hdr_drop;
      end
    end
  end

  // The VC state is meaningful only between a header and its tail, so it needs no reset.
  always_ff @(posedge clk) begin
    for (int unsigned v = 0; v < RspVcs; v++) begin
      vc_slot_q[v] <= vc_slot_d[v];
      vc_beat_q[v] <= vc_beat_d[v];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      vc_drop_q <= '0;
    end else begin
      vc_drop_q <= vc_drop_d;
    end
  end

  // LATE event, with the response VC (escape or adaptive) of the dropped packet.
  bsn_err_event #(
      .INFO_W(1)
  ) u_late_event (
      .clk   (clk),
      .rst   (rst),
      .fire  (in_head && hdr_late && !in_bad_q),
      .info  (in_vc_q),
      .valid (late_valid),
      .info_q(late_vc_q)
  );

  assign late_vc   = late_vc_q ? VC_RSP_ADAPTIVE : VC_RSP_ESCAPE;

  // The flit entering the input register: a data flit takes the slot and beat index that its
  // VC state holds in the next cycle (the header in the input register may update it now).
  assign nxt_valid = net_in.valid && !flit_is_head(net_in.ftype) && !vc_drop_d[net_in.vc[0]];
  assign nxt_slot  = vc_slot_d[net_in.vc[0]];
  assign nxt_idx   = vc_beat_d[net_in.vc[0]];

  always_ff @(posedge clk) begin
    if (net_in.valid) begin
      beat_slot_q <= nxt_slot;
      beat_idx_q  <= nxt_idx;
    end
  end

  // R beat: any non-head flit (only read responses have data flits) of a packet not dropped.
  assign beat_valid = in_valid_q && !flit_is_head(in_ftype_q) && !vc_drop_q[in_vc_q];
  assign beat_slot  = beat_slot_q;
  assign beat_idx   = beat_idx_q;
  assign beat_data  = in_data_q;
  assign beat_resp  = in_resp_q;
  assign beat_prot  = in_prot_q;

  // Write response: one head-tail flit.
  assign wrsp_valid = in_head && (hdr.rt.pkt_type == PKT_WR_RSP) && !hdr_drop;
  assign wrsp_slot  = hdr.txn.tag[SlotW-1:0];
  assign wrsp_resp  = hdr.resp;

  // Header fields that the reorder buffer does not use: routing fields, the stream (the slot's
  // stream is known from allocation), reserved bits and the upper tag bits at small ENTRIES.
  logic unused_hdr;
  assign unused_hdr = ^{hdr, net_in.side};

endmodule
