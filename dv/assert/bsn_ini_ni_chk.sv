// Bound checker of bsn_ini_ni (bound into every instance by bsn_ini_ni_bind.sv).
//
// AXI port: VALID held and payload stable until READY on AR, AW and W (manager side) and on R
// and B (NI side); the port assumptions of the NI (AxSIZE within the bus, INCR bursts inside one
// 4 KB page, FIXED and WRAP and exclusive bursts at most 16 beats, WLAST exactly on the last beat
// of each write); W never accepted before its AW (counts of AW and WLAST handshakes of earlier
// cycles). Link: a flit only on a request VC and only with a credit (own counter per VC, reset
// to VC_DEPTH), never more than VC_DEPTH credits, packets contiguous per VC. Slots: allocation
// only while free_valid; per direction no more parts allocated than the accepted requests
// contain; every mapped allocation (slot and generation: an expired slot is reserved again
// while its old packet waits) is injected exactly once, and every head flit carries a pending
// slot and generation; lerr_valid only for a pending unmapped write;
// retirement only of a stream with allocated slots; a decode-error event only in the cycle after
// the allocation of an unmapped part. VC pinning: a pinning of a stream (ID tracker entry) of a
// direction runs from the allocation that finds the stream's count (parts, counted as the ID
// tracker counts them) at zero until the count is zero again; all packets allocated in one
// pinning use one VC, and its first packet takes the VC of the QoS class of the pinning's first
// request (level 2 and 3: VC 1). An expired slot retires like any other, so a pinning can end
// while a packet of it still waits in the NI (its slot even reserved again): that packet still
// leaves on its own pinning's VC, and the next pinning of the stream may take the other VC and
// pass it. This is correct: the expired transaction was completed at the AXI port (SLVERR, in
// its ID order) before the count reached zero, so no later request of its ID is ordered behind
// it; its request may still reach the target after later ones, as a timed-out request still in
// the network may, and its response is dropped as late. Class ordering: each allocated part
// belongs to the oldest accepted request of its AXI ID with parts left (writes: the oldest
// write), with that part's length, last flag and address in its header; the mapped parts of one
// pinning leave on the link in allocation order, and a part passes a pending part of an earlier
// pinning of its stream only from the other VC; the link sends VC 1 when both VCs request unless
// VC 1 went in the last LINK_HI_RUN such cycles, so a requesting VC 0 waits at most LINK_HI_RUN
// cycles.
// Multicast: a multicast head is one flit at every width, with its part's slot offset and
// length, a non-empty destination set and the port set of that set at its source; an unrolled
// multicast part (alloc_heads copies) sends that many unicast heads with the one tag, each with
// the slot offset as its address; the tag stays pending until the last.
// Checks start after the first reset and are off while rst is high; the AXI port checks are also
// off while the NI's reset input rst_in_n is low (it may fall between clock edges, when a manager
// drops its VALIDs with it, while rst follows only two edges later).
module bsn_ini_ni_chk
  import bsn_pkg::*;
#(
    parameter int unsigned FLIT_W         = 128,
    parameter int unsigned VC_DEPTH       = 4,
    parameter int unsigned AXI_ID_W       = 8,
    parameter int unsigned ROB_ENTRIES    = 64,
    parameter int unsigned ID_TRK_ENTRIES = 16,
    parameter int unsigned MESH_X         = 4
) (
    input logic                                    clk,
    input logic                                    rst,
    // Reset input of the NI's clock domain (noc_clk), active low, before its synchronizer
    input logic                                    rst_in_n,
    // Node bypass: a fault map is applied (every new ID takes VC 0)
    input logic                                    fault_on,
    // AXI AR
    input logic                                    arvalid,
    input logic                                    arready,
    input logic       [              AXI_ID_W-1:0] arid,
    input addr_t                                   araddr,
    input logic       [                       7:0] arlen,
    input logic       [                       2:0] arsize,
    input logic       [                       1:0] arburst,
    input logic                                    arlock,
    input logic       [                       3:0] arcache,
    input logic       [                       2:0] arprot,
    input logic       [                       3:0] arqos,
    // AXI AW
    input logic                                    awvalid,
    input logic                                    awready,
    input logic       [              AXI_ID_W-1:0] awid,
    input addr_t                                   awaddr,
    input logic       [                       7:0] awlen,
    input logic       [                       2:0] awsize,
    input logic       [                       1:0] awburst,
    input logic                                    awlock,
    input logic       [                       3:0] awcache,
    input logic       [                       2:0] awprot,
    input logic       [                       3:0] awqos,
    input logic       [                       5:0] awatop,
    // AXI W
    input logic                                    wvalid,
    input logic                                    wready,
    input logic       [                FLIT_W-1:0] wdata,
    input logic       [              FLIT_W/8-1:0] wstrb,
    input logic                                    wlast,
    // AXI R and B
    input logic                                    rvalid,
    input logic                                    rready,
    input logic       [              AXI_ID_W-1:0] rid,
    input logic       [                FLIT_W-1:0] rdata,
    input logic       [                       1:0] rresp,
    input logic                                    rlast,
    input logic                                    bvalid,
    input logic                                    bready,
    input logic       [              AXI_ID_W-1:0] bid,
    input logic       [                       1:0] bresp,
    // Request link
    input logic                                    out_valid,
    input flit_type_e                              out_ftype,
    input vc_t                                     out_vc,
    input logic       [                FLIT_W-1:0] out_data,
    input logic                                    out_crd_valid,
    input vc_t                                     out_crd_vc,
    // Slot interface
    input logic                                    free_valid,
    input logic       [   $clog2(ROB_ENTRIES)-1:0] free_slot,
    input gen_t                                    free_gen,         // generation it takes
    input logic                                    alloc_valid,
    input logic                                    alloc_write,
    input logic                                    alloc_rslot,      // R slot of an atomic
    input logic                                    alloc_decerr,
    input logic                                    alloc_last,
    input logic       [$clog2(ID_TRK_ENTRIES)-1:0] alloc_stream,
    input logic       [              AXI_ID_W-1:0] alloc_id,
    input logic       [             PKT_LEN_W-1:0] alloc_len,
    input logic                                    lerr_valid,
    input logic       [   $clog2(ROB_ENTRIES)-1:0] lerr_slot,
    input logic                                    retire_r_valid,
    input logic       [$clog2(ID_TRK_ENTRIES)-1:0] retire_r_stream,
    input logic                                    retire_b_valid,
    input logic       [$clog2(ID_TRK_ENTRIES)-1:0] retire_b_stream,
    // Multicast: heads that the allocated part sends (unrolled: one per destination), and
    // whether it is an unrolled multicast part
    input logic       [                       4:0] alloc_heads,
    input logic                                    alloc_unroll,
    // Decode-error event
    input logic                                    decerr_valid,
    // Link arbitration inside the injection stage: VCs with a flit and a credit, VC sent
    input logic       [          VCS_PER_VNET-1:0] link_req,
    input logic       [          VCS_PER_VNET-1:0] vc_send
);

  localparam int unsigned NumReqVcs = VCS_PER_VNET;
  localparam int unsigned MaxSize = $clog2(FLIT_W / 8);
  localparam int unsigned HdrFlits = req_hdr_flits(FLIT_W);
  localparam int unsigned LinkHiRun = 4;  // the specification's starvation bound of VC 0
  localparam int unsigned NumGens = 1 << GEN_W;

  // An accepted address request, until all its parts are allocated.
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    bit                  cls;      // QoS class of the request
    int unsigned         parts;    // parts not yet allocated
    int unsigned         part;     // index of the next part
    bit                  started;  // its first part is allocated
    addr_t               addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic [5:0]          atop;     // AWATOP (atomics: one part, two with an R slot)
  } ax_rec_t;

  bit reset_seen;
  int credits[NumReqVcs];
  bit in_pkt[NumReqVcs];
  // Per slot and generation: an allocation whose packet has not yet left, its head flits still
  // to come, and whether it is an unrolled multicast part.
  bit inj_pending[ROB_ENTRIES][NumGens];
  int unsigned heads_due[ROB_ENTRIES][NumGens];
  bit unroll_tag[ROB_ENTRIES][NumGens];
  bit lerr_pending[ROB_ENTRIES];
  int unsigned parts_due[2];
  int unsigned stream_slots[2][ID_TRK_ENTRIES];
  // Slots outstanding per direction and AXI ID, and the AXI ID of each stream's slots
  int unsigned id_slots[2][1<<AXI_ID_W];
  logic [AXI_ID_W-1:0] stream_id[2][ID_TRK_ENTRIES];
  int unsigned aw_hs_cnt;
  int unsigned wlast_hs_cnt;
  int unsigned w_beat;
  int unsigned aw_len_q[$];
  logic [TAG_W-1:0] head_tag;
  gen_t head_gen;
  int unsigned head_key;  // slot and generation of the head flit (stream order key)
  route_hdr_t head_rt;
  txn_hdr_t head_txn;
  // A mapped part pending on the link: its slot and generation (stream order key) and pinning.
  typedef struct {
    int unsigned key;
    int unsigned pinning;
  } tag_rec_t;

  int unsigned stream_outs[2][ID_TRK_ENTRIES];  // parts counted as the ID tracker does
  // Pinnings, numbered from 1 in the order they start: each stream's current one, the class of
  // each pinning's first request, the VC of each pinning from its first packet on, and the
  // pinning of each mapped allocation (slot and generation).
  int unsigned cur_pin[2][ID_TRK_ENTRIES];
  int unsigned n_pins;
  bit pin_cls[int unsigned];
  vc_t pin_vc[int unsigned];
  int unsigned tag_pin[ROB_ENTRIES][NumGens];
  ax_rec_t ax_q[2][$];  // accepted requests with parts left, in AXI order
  tag_rec_t stream_tags[2][ID_TRK_ENTRIES][$];  // mapped parts of a stream, allocation order
  addr_t exp_addr[ROB_ENTRIES][NumGens];  // header address of the part in a slot (generation)
  logic [PKT_LEN_W-1:0] exp_len[ROB_ENTRIES][NumGens];
  logic [FLIT_W-1:0] hdr_lo[NumReqVcs];  // 64-bit flits: head flit waiting for its second flit
  bit hdr_wait[NumReqVcs];
  int unsigned hi_run;  // VC 1 sent in a row while both VCs requested
  int unsigned lo_wait;  // cycles a requesting VC 0 was not sent

  initial reset_seen = 1'b0;
  initial n_pins = 0;

  // AXI port checks: off during reset, and from the fall of the reset input on.
  logic port_off;
  assign port_off = rst || !reset_seen || !rst_in_n;

  assign head_tag = out_data[ROUTE_HDR_W+:TAG_W];
  assign head_rt  = out_data[ROUTE_HDR_W-1:0];
  assign head_txn = out_data[ROUTE_HDR_W+:TXN_HDR_W];
  assign head_gen = head_txn.gen;
  assign head_key = int'(head_gen) * ROB_ENTRIES + int'(head_tag);

  // Port assumption on one address request.
  function automatic bit ax_legal(addr_t addr, logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                  logic lock);
    logic [12:0] end_ofs;
    bit          ok;
    ok = (int'(size) <= MaxSize) && (burst != 2'b11);
    if (burst == BURST_INCR) begin
      end_ofs = {1'b0, addr[11:0] & ~((12'd1 << size) - 12'd1)} +
                (13'(len) << size) + (13'd1 << size);
      ok = ok && (end_ofs <= 13'h1000);
    end else begin
      ok = ok && (len <= 8'd15);
    end
    // An exclusive above 16 beats breaks the AXI4 exclusive rules but is within the port's
    // behaviour: the NI refuses it with SLVERR.
    return ok;
  endfunction

  // The VC of a pinning: that of its first packet once sent, else that of its first request's
  // class (every class starts on VC 0 while a fault map is applied).
  function automatic vc_t pin_vc_of(int unsigned pn);
    if (pin_vc.exists(pn)) return pin_vc[pn];
    return (pin_cls[pn] && !fault_on) ? VC_REQ_HIGH : VC_REQ_NORMAL;
  endfunction

  // Multicast head: slot offset and length of its part, destination set and port set.
  task automatic check_mc_hdr(logic [HDR_W-1:0] bits);
    mcast_hdr_t m;
    m = mcast_hdr_t'(bits);
    if (int'(m.txn.tag) < ROB_ENTRIES) begin
      a_mc_hdr :
      assert (m.rt.pkt_type == PKT_MCAST_INV &&
              m.ofs == exp_addr[m.txn.tag][m.txn.gen][MCAST_OFS_LSB+:MCAST_OFS_W] &&
              4'(m.len) == 4'(exp_len[m.txn.tag][m.txn.gen]) && m.dst_mask != '0 &&
              m.rt.ports == mcast_port_set(
          MESH_X, m.rt.src_x, m.rt.src_y, m.dst_mask
      ) && m.rsvd_hi == '0)
      else
        $error(
            "bsn_ini_ni_chk: slot %0d multicast header ofs %h len %0d set %h ports %b",
            m.txn.tag,
            m.ofs,
            m.len,
            m.dst_mask,
            m.rt.ports
        );
    end
  endtask

  // Address and length of a request header against its slot's part (an unrolled multicast
  // copy: the slot offset as its address).
  task automatic check_hdr(logic [HDR_W-1:0] bits);
    req_hdr_t h;
    addr_t    a;
    h = req_hdr_t'(bits);
    if (int'(h.txn.tag) < ROB_ENTRIES) begin
      a = exp_addr[h.txn.tag][h.txn.gen];
      if (unroll_tag[h.txn.tag][h.txn.gen]) begin
        a                             = '0;
        a[MCAST_OFS_LSB+:MCAST_OFS_W] = exp_addr[h.txn.tag][h.txn.gen][MCAST_OFS_LSB+:MCAST_OFS_W];
      end
      a_part_hdr :
      assert (h.addr == a && h.len == exp_len[h.txn.tag][h.txn.gen])
      else
        $error(
            "bsn_ini_ni_chk: slot %0d gen %0d header addr %h len %0d, its part addr %h len %0d",
            h.txn.tag,
            h.txn.gen,
            h.addr,
            h.len,
            exp_addr[h.txn.tag][h.txn.gen],
            exp_len[h.txn.tag][h.txn.gen]
        );
    end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
      for (int v = 0; v < NumReqVcs; v++) begin
        credits[v] = int'(VC_DEPTH);
        in_pkt[v]  = 1'b0;
      end
      for (int e = 0; e < ROB_ENTRIES; e++) begin
        for (int g = 0; g < NumGens; g++) inj_pending[e][g] = 1'b0;
        lerr_pending[e] = 1'b0;
      end
      for (int d = 0; d < 2; d++) begin
        parts_due[d] = 0;
        for (int s = 0; s < ID_TRK_ENTRIES; s++) begin
          stream_slots[d][s] = 0;
          stream_id[d][s]    = '0;
          stream_outs[d][s]  = 0;
        end
      end
      aw_hs_cnt    = 0;
      wlast_hs_cnt = 0;
      for (int d = 0; d < 2; d++) begin
        for (int i = 0; i < (1 << AXI_ID_W); i++) id_slots[d][i] = 0;
      end
      ax_q[0].delete();
      ax_q[1].delete();
      for (int d = 0; d < 2; d++) begin
        for (int s = 0; s < ID_TRK_ENTRIES; s++) stream_tags[d][s].delete();
      end
      pin_cls.delete();
      pin_vc.delete();
      for (int v = 0; v < NumReqVcs; v++) hdr_wait[v] = 1'b0;
      hi_run  = 0;
      lo_wait = 0;
      w_beat  = 0;
      aw_len_q.delete();
    end else if (reset_seen) begin
      // ---- W never before its AW: counts of earlier cycles only
      if (wvalid && wready) begin
        a_w_after_aw :
        assert (!rst_in_n || aw_hs_cnt > wlast_hs_cnt)
        else $error("bsn_ini_ni_chk: W beat accepted before its AW");
        if (aw_len_q.size() != 0) begin
          a_wlast :
          assert (!rst_in_n || wlast == (w_beat == aw_len_q[0]))
          else
            $error(
                "bsn_ini_ni_chk: WLAST %0d on beat %0d of a %0d-beat write",
                wlast,
                w_beat,
                aw_len_q[0] + 1
            );
          if (w_beat == aw_len_q[0]) begin
            void'(aw_len_q.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
        if (wlast) wlast_hs_cnt++;
      end
      // ---- Address requests
      if (arvalid && arready) begin
        a_ar_legal :
        assert (!rst_in_n || ax_legal(araddr, arlen, arsize, arburst, arlock))
        else
          $error(
              "bsn_ini_ni_chk: AR outside the port assumptions (addr %h len %0d size %0d)",
              araddr,
              arlen,
              arsize
          );
        parts_due[0] += int'(arlen[7:4]) + 1;
        ax_q[0].push_back('{arid, arqos[3], int'(arlen[7:4]) + 1, 0, 1'b0, araddr, arlen, arsize,
                          arburst, 6'd0});
      end
      if (awvalid && awready) begin
        a_aw_legal :
        assert (!rst_in_n || ax_legal(awaddr, awlen, awsize, awburst, awlock))
        else
          $error(
              "bsn_ini_ni_chk: AW outside the port assumptions (addr %h len %0d size %0d)",
              awaddr,
              awlen,
              awsize
          );
        begin
          int unsigned np;
          np = (awatop == '0) ? int'(awlen[7:4]) + 1 : (awatop[5] ? 2 : 1);
          parts_due[1] += np;
          ax_q[1].push_back('{awid, awqos[3], np, 0, 1'b0, awaddr, awlen, awsize, awburst, awatop});
        end
        aw_len_q.push_back(int'(awlen));
        aw_hs_cnt++;
      end
      // ---- Link: credits, VCs, contiguity, one injection per allocated slot
      if (out_valid) begin
        a_flit_vc :
        assert (int'(out_vc) < NumReqVcs)
        else $error("bsn_ini_ni_chk: request flit on VC %0d", out_vc);
        if (int'(out_vc) < NumReqVcs) begin
          a_flit_credit :
          assert (credits[out_vc] > 0)
          else $error("bsn_ini_ni_chk: flit on VC %0d without a credit", out_vc);
          credits[out_vc]--;
          if (flit_is_head(out_ftype)) begin
            a_head_outside :
            assert (!in_pkt[out_vc])
            else $error("bsn_ini_ni_chk: head flit inside a packet on VC %0d", out_vc);
            a_head_tag :
            assert ((int'(head_tag) < ROB_ENTRIES) && inj_pending[head_tag][head_gen])
            else
              $error(
                  "bsn_ini_ni_chk: head flit with tag %0d gen %0d that was not allocated",
                  head_tag,
                  head_gen
              );
            if (int'(head_tag) < ROB_ENTRIES) begin
              if (heads_due[head_tag][head_gen] > 0) heads_due[head_tag][head_gen]--;
              if (heads_due[head_tag][head_gen] == 0) inj_pending[head_tag][head_gen] = 1'b0;
            end
            begin
              int d;
              int st;
              d  = (head_rt.pkt_type == PKT_WR_REQ || head_rt.pkt_type == PKT_ATOMIC_REQ ||
                    head_rt.pkt_type == PKT_MCAST_INV) ? 1 : 0;
              st = int'(head_txn.stream);
              if (st < ID_TRK_ENTRIES && int'(head_tag) < ROB_ENTRIES) begin
                int unsigned pn;
                int          idx;
                pn  = tag_pin[head_tag][head_gen];
                idx = -1;
                // The oldest pending part of the head's pinning; pending parts of earlier
                // pinnings before it are passed, which only the other VC may do.
                for (int i = 0; i < stream_tags[d][st].size(); i++) begin
                  if (idx < 0 && stream_tags[d][st][i].pinning == pn) idx = i;
                end
                a_stream_order :
                assert (idx >= 0 && stream_tags[d][st][idx].key == head_key)
                else
                  $error(
                      "bsn_ini_ni_chk: stream %0d (write %0d) sent slot %0d gen %0d out of order",
                      st,
                      d,
                      head_tag,
                      head_gen
                  );
                for (int i = 0; i < idx; i++) begin
                  a_pin_pass :
                  assert (pin_vc_of(stream_tags[d][st][i].pinning) != out_vc)
                  else
                    $error(
                        "bsn_ini_ni_chk: stream %0d (write %0d) passed an older part on VC %0d",
                        st,
                        d,
                        out_vc
                    );
                end
                if (idx >= 0 && stream_tags[d][st][idx].key == head_key &&
                    !inj_pending[head_tag][head_gen]) begin
                  stream_tags[d][st].delete(idx);
                end
                if (pin_vc.exists(pn)) begin
                  a_vc_pinned :
                  assert (out_vc == pin_vc[pn])
                  else
                    $error(
                        "bsn_ini_ni_chk: stream %0d (write %0d) moved from VC %0d to VC %0d",
                        st,
                        d,
                        pin_vc[pn],
                        out_vc
                    );
                end else begin
                  a_vc_class :
                  assert (out_vc == pin_vc_of(pn))
                  else
                    $error(
                        "bsn_ini_ni_chk: stream %0d on VC %0d, its first request's class %0d",
                        st,
                        out_vc,
                        pin_cls[pn]
                    );
                  pin_vc[pn] = out_vc;
                end
              end
            end
          end else begin
            a_body_inside :
            assert (in_pkt[out_vc])
            else $error("bsn_ini_ni_chk: body or tail flit outside a packet on VC %0d", out_vc);
          end
          // Header address and length of the part, once the whole header is on the link.
          if (flit_is_head(out_ftype) && head_rt.mcast) begin
            check_mc_hdr(HDR_W'(out_data[MCAST_HDR_USED_W-1:0]));
          end else if (flit_is_head(out_ftype) && HdrFlits == 1) begin
            check_hdr(HDR_W'(out_data));
          end else if (flit_is_head(out_ftype)) begin
            hdr_lo[out_vc]   = out_data;
            hdr_wait[out_vc] = 1'b1;
          end else if (hdr_wait[out_vc]) begin
            check_hdr(HDR_W'({out_data, hdr_lo[out_vc]}));
            hdr_wait[out_vc] = 1'b0;
          end
          in_pkt[out_vc] = !flit_is_tail(out_ftype);
        end
      end
      // ---- Link arbitration: VC 1 first, VC 0 after LinkHiRun VC 1 flits in a row
      if (link_req == 2'b11) begin
        a_link_prio :
        assert (vc_send == ((hi_run == LinkHiRun) ? 2'b01 : 2'b10))
        else
          $error(
              "bsn_ini_ni_chk: both VCs request, VC %0b sent after %0d VC 1 flits", vc_send, hi_run
          );
        hi_run = (hi_run == LinkHiRun) ? 0 : hi_run + 1;
      end else begin
        a_link_single :
        assert (vc_send == link_req)
        else $error("bsn_ini_ni_chk: link request %0b, sent %0b", link_req, vc_send);
        hi_run = 0;
      end
      lo_wait = (link_req[0] && !vc_send[0]) ? lo_wait + 1 : 0;
      a_lo_bound :
      assert (lo_wait <= LinkHiRun)
      else $error("bsn_ini_ni_chk: VC 0 waited %0d cycles with a flit and a credit", lo_wait);
      // A credit sampled at this edge is usable only for flits sent from now on.
      if (out_crd_valid) begin
        a_crd_vc :
        assert (int'(out_crd_vc) < NumReqVcs)
        else $error("bsn_ini_ni_chk: credit returned on response VC %0d", out_crd_vc);
        if (int'(out_crd_vc) < NumReqVcs) begin
          credits[out_crd_vc]++;
          a_crd_max :
          assert (credits[out_crd_vc] <= int'(VC_DEPTH))
          else $error("bsn_ini_ni_chk: more than VC_DEPTH credits on VC %0d", out_crd_vc);
        end
      end
      // ---- Local completion of unmapped writes
      if (lerr_valid) begin
        a_lerr :
        assert (lerr_pending[lerr_slot])
        else
          $error(
              "bsn_ini_ni_chk: lerr_valid for slot %0d, not a pending unmapped write", lerr_slot
          );
        lerr_pending[lerr_slot] = 1'b0;
      end
      // ---- Allocation, before this cycle's retirement: the ID tracker sees an entry whose last
      // slot retires in this cycle as still valid
      if (alloc_valid && free_valid) begin
        a_parts :
        assert (parts_due[alloc_write||alloc_rslot] != 0)
        else $error("bsn_ini_ni_chk: more parts allocated than requested (write %0d)", alloc_write);
        if (parts_due[alloc_write||alloc_rslot] != 0) parts_due[alloc_write||alloc_rslot]--;
        // A slot allocated again after its expiry may still have its old packet waiting; the
        // new generation tells them apart, so only the same slot and generation is a repeat.
        a_alloc_once :
        assert (!inj_pending[free_slot][free_gen] && !lerr_pending[free_slot])
        else
          $error(
              "bsn_ini_ni_chk: slot %0d gen %0d allocated again before its packet",
              free_slot,
              free_gen
          );
        if (!alloc_decerr && !alloc_rslot) begin
          inj_pending[free_slot][free_gen] = 1'b1;
          heads_due[free_slot][free_gen]   = (alloc_unroll && alloc_heads != 0) ?
              int'(alloc_heads) : 1;
          unroll_tag[free_slot][free_gen] = alloc_unroll;
        end
        if (alloc_decerr && alloc_write) lerr_pending[free_slot] = 1'b1;
        begin
          int k;
          int d;
          d = (alloc_write || alloc_rslot) ? 1 : 0;
          k = -1;
          // The part belongs to the oldest request of its ID with parts left; writes keep AW order.
          for (int i = 0; i < ax_q[d].size(); i++) begin
            if (k < 0 && ax_q[d][i].id == alloc_id) k = i;
          end
          a_alloc_id :
          assert (k >= 0)
          else
            $error(
                "bsn_ini_ni_chk: part of ID %0h allocated, no request of it (write %0d)",
                alloc_id,
                d
            );
          if (d == 1) begin
            a_wr_order :
            assert (k == 0)
            else $error("bsn_ini_ni_chk: write part allocated before an earlier write's");
          end
          if (k >= 0) begin
            int unsigned                 last_part;
            logic        [PKT_LEN_W-1:0] len_exp;
            addr_t                       addr_exp;
            logic        [         11:0] ofs;
            bit                          amo;
            bit                          last_exp;
            amo = (ax_q[d][k].atop != '0);
            last_part = amo ? (ax_q[d][k].atop[5] ? 1 : 0) : int'(ax_q[d][k].len[7:4]);
            len_exp   = (ax_q[d][k].part == last_part) ? ax_q[d][k].len[3:0] :
                                                         PKT_LEN_W'(MAX_PKT_BEATS - 1);
            last_exp = (ax_q[d][k].part == last_part) || amo;
            if (amo && ax_q[d][k].part == 0 && ax_q[d][k].atop[5]) begin
              // R slot: the atomic's R beats (Compare: half of the outbound transfers).
              len_exp = (ax_q[d][k].atop == 6'b11_0001) ? ax_q[d][k].len[3:0] >> 1 :
                                                          ax_q[d][k].len[3:0];
            end
            a_amo_rslot :
            assert (alloc_rslot == (amo && ax_q[d][k].part == 0 && ax_q[d][k].atop[5]))
            else $error("bsn_ini_ni_chk: R slot allocation of ID %0h out of place", alloc_id);
            if (amo && ax_q[d][k].part == 0) begin
              // Unique ID: no slot of the atomic's ID outstanding in either direction.
              a_amo_unique :
              assert (id_slots[0][alloc_id] == 0 && id_slots[1][alloc_id] == 0)
              else
                $error(
                    "bsn_ini_ni_chk: atomic of ID %0h allocated while the ID is outstanding",
                    alloc_id
                );
            end
            a_part_len :
            assert (alloc_len == len_exp && alloc_last == last_exp)
            else
              $error(
                  "bsn_ini_ni_chk: part %0d of ID %0h allocated with len %0d last %0d",
                  ax_q[d][k].part,
                  alloc_id,
                  alloc_len,
                  alloc_last
              );
            addr_exp = ax_q[d][k].addr;
            if (ax_q[d][k].part != 0 && ax_q[d][k].burst == BURST_INCR && !amo) begin
              ofs            = ax_q[d][k].addr[11:0] & ~((12'd1 << ax_q[d][k].size) - 12'd1);
              ofs            = ofs + 12'((ax_q[d][k].part * MAX_PKT_BEATS) << ax_q[d][k].size);
              addr_exp[11:0] = ofs;
            end
            exp_addr[free_slot][free_gen] = addr_exp;
            exp_len[free_slot][free_gen]  = len_exp;
            if (amo) begin
              // Each part of an atomic counts one slot in its own direction's tracker.
              int unsigned dd;
              dd = alloc_rslot ? 0 : 1;
              if (stream_outs[dd][alloc_stream] == 0) begin
                n_pins++;
                cur_pin[dd][alloc_stream] = n_pins;
                pin_cls[n_pins]           = ax_q[d][k].cls;
              end
              stream_outs[dd][alloc_stream] += 1;
              ax_q[d][k].started = 1'b1;
            end else if (!ax_q[d][k].started) begin
              // The ID tracker counts every part of a request from its first part on.
              if (stream_outs[d][alloc_stream] == 0) begin
                n_pins++;
                cur_pin[d][alloc_stream] = n_pins;
                pin_cls[n_pins]          = ax_q[d][k].cls;
              end
              stream_outs[d][alloc_stream] += ax_q[d][k].parts;
              ax_q[d][k].started = 1'b1;
            end
            if (!alloc_decerr && !alloc_rslot) begin
              tag_rec_t tr;
              tr.key                       = int'(free_gen) * ROB_ENTRIES + int'(free_slot);
              tr.pinning                   = cur_pin[d][alloc_stream];
              tag_pin[free_slot][free_gen] = cur_pin[d][alloc_stream];
              stream_tags[d][alloc_stream].push_back(tr);
            end
            ax_q[d][k].parts--;
            ax_q[d][k].part++;
            if (ax_q[d][k].parts == 0) ax_q[d].delete(k);
          end
        end
        stream_slots[alloc_write][alloc_stream]++;
        stream_id[alloc_write][alloc_stream] = alloc_id;
        id_slots[alloc_write][alloc_id]++;
      end
      // ---- Retirement
      if (retire_r_valid) begin
        a_retire_r :
        assert (stream_slots[0][retire_r_stream] != 0)
        else $error("bsn_ini_ni_chk: read retirement on stream %0d without slots", retire_r_stream);
        if (stream_slots[0][retire_r_stream] != 0) stream_slots[0][retire_r_stream]--;
        if (id_slots[0][stream_id[0][retire_r_stream]] != 0) begin
          id_slots[0][stream_id[0][retire_r_stream]]--;
        end
        if (stream_outs[0][retire_r_stream] != 0) stream_outs[0][retire_r_stream]--;
      end
      if (retire_b_valid) begin
        a_retire_b :
        assert (stream_slots[1][retire_b_stream] != 0)
        else
          $error("bsn_ini_ni_chk: write retirement on stream %0d without slots", retire_b_stream);
        if (stream_slots[1][retire_b_stream] != 0) stream_slots[1][retire_b_stream]--;
        if (id_slots[1][stream_id[1][retire_b_stream]] != 0) begin
          id_slots[1][stream_id[1][retire_b_stream]]--;
        end
        if (stream_outs[1][retire_b_stream] != 0) stream_outs[1][retire_b_stream]--;
      end
    end
  end

  // ---- Handshake stability (AXI port)
  a_ar_stable :
  assert property (@(posedge clk) disable iff (port_off) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
  ))
  else $error("bsn_ini_ni_chk: AR dropped or changed before arready");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (port_off) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
  ))
  else $error("bsn_ini_ni_chk: AW dropped or changed before awready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (port_off) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("bsn_ini_ni_chk: W dropped or changed before wready");

  a_r_stable :
  assert property (@(posedge clk) disable iff (port_off) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("bsn_ini_ni_chk: R dropped or changed before rready");

  a_b_stable :
  assert property (@(posedge clk) disable iff (port_off) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("bsn_ini_ni_chk: B dropped or changed before bready");

  // ---- Slot interface
  a_alloc_offer :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) alloc_valid |-> free_valid)
  else $error("bsn_ini_ni_chk: allocation without a free slot");

  a_decerr_event :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) decerr_valid |-> $past(
      alloc_valid && free_valid && alloc_decerr
  ))
  else $error("bsn_ini_ni_chk: decode-error event without an unmapped allocation");

  // Signals checked only for stability, or not at all (response contents are the reorder
  // buffer's checker's).
  logic unused_chk;
  assign unused_chk = ^{alloc_last};

endmodule
