// Bound checker of bsn_axi_adapter (bound into every instance by bsn_adapter_bind.sv).
//
// Handshakes: on both ports and all five channels, VALID stays high and the payload stable
// until READY. Agent W: WLAST on beat len of its burst (W bursts and AW matched in order).
// NI W: per agent burst, the number of NI W beats that the adapter specification gives
// (computed here from the AXI beat addresses, independently of the RTL), ending with WLAST; and
// per NI AW, len + 1 beats ending with WLAST (a single-beat AtomicCompare through a downsizer:
// the NI beats of its whole size window). Agent R: exactly one RLAST per AR, on beat len of
// the oldest outstanding read of its ID; no R of an ID without an outstanding read. An AXI5 atomic
// that returns data (AWATOP[5]) counts as an outstanding read of its AWID at its AW handshake, of
// len + 1 beats (AtomicCompare: (len >> 1) + 1, the inbound data is half the outbound); an atomic
// is never packed by the upsizer. Agent B: one per AW, never of an ID without an outstanding
// write.
// Checks start after the first reset and are off while the reset of their domain is high, and
// from the fall of that domain's reset input on (agent_rst_in_n, noc_rst_in_n: it may fall
// between clock edges, when a manager drops its VALIDs with it, while the synchronized reset
// follows only two edges later).
module bsn_axi_adapter_chk #(
    parameter int unsigned AGENT_W = 128,
    parameter int unsigned NI_W    = 128,
    parameter int unsigned ID_W    = 8
) (
    // Agent port (agent_clk)
    input logic                 agent_clk,
    input logic                 agent_rst,
    // Reset input of the agent port's domain, active low, before its synchronizer
    input logic                 agent_rst_in_n,
    input logic [     ID_W-1:0] a_awid,
    input logic [         39:0] a_awaddr,
    input logic [          7:0] a_awlen,
    input logic [          2:0] a_awsize,
    input logic [          1:0] a_awburst,
    input logic                 a_awlock,
    input logic [          3:0] a_awcache,
    input logic [          2:0] a_awprot,
    input logic [          3:0] a_awqos,
    input logic [          5:0] a_awatop,
    input logic                 a_awvalid,
    input logic                 a_awready,
    input logic [  AGENT_W-1:0] a_wdata,
    input logic [AGENT_W/8-1:0] a_wstrb,
    input logic                 a_wlast,
    input logic                 a_wvalid,
    input logic                 a_wready,
    input logic [     ID_W-1:0] a_bid,
    input logic [          1:0] a_bresp,
    input logic                 a_bvalid,
    input logic                 a_bready,
    input logic [     ID_W-1:0] a_arid,
    input logic [         39:0] a_araddr,
    input logic [          7:0] a_arlen,
    input logic [          2:0] a_arsize,
    input logic [          1:0] a_arburst,
    input logic                 a_arlock,
    input logic [          3:0] a_arcache,
    input logic [          2:0] a_arprot,
    input logic [          3:0] a_arqos,
    input logic                 a_arvalid,
    input logic                 a_arready,
    input logic [     ID_W-1:0] a_rid,
    input logic [  AGENT_W-1:0] a_rdata,
    input logic [          1:0] a_rresp,
    input logic                 a_rlast,
    input logic                 a_rvalid,
    input logic                 a_rready,
    // NI port (noc_clk)
    input logic                 noc_clk,
    input logic                 noc_rst,
    // Reset input of the NI port's domain, active low, before its synchronizer
    input logic                 noc_rst_in_n,
    input logic [     ID_W-1:0] n_awid,
    input logic [         39:0] n_awaddr,
    input logic [          7:0] n_awlen,
    input logic [          2:0] n_awsize,
    input logic [          1:0] n_awburst,
    input logic                 n_awlock,
    input logic [          3:0] n_awcache,
    input logic [          2:0] n_awprot,
    input logic [          3:0] n_awqos,
    input logic [          5:0] n_awatop,
    input logic                 n_awvalid,
    input logic                 n_awready,
    input logic [     NI_W-1:0] n_wdata,
    input logic [   NI_W/8-1:0] n_wstrb,
    input logic                 n_wlast,
    input logic                 n_wvalid,
    input logic                 n_wready,
    input logic [     ID_W-1:0] n_bid,
    input logic [          1:0] n_bresp,
    input logic                 n_bvalid,
    input logic                 n_bready,
    input logic [     ID_W-1:0] n_arid,
    input logic [         39:0] n_araddr,
    input logic [          7:0] n_arlen,
    input logic [          2:0] n_arsize,
    input logic [          1:0] n_arburst,
    input logic                 n_arlock,
    input logic [          3:0] n_arcache,
    input logic [          2:0] n_arprot,
    input logic [          3:0] n_arqos,
    input logic                 n_arvalid,
    input logic                 n_arready,
    input logic [     ID_W-1:0] n_rid,
    input logic [     NI_W-1:0] n_rdata,
    input logic [          1:0] n_rresp,
    input logic                 n_rlast,
    input logic                 n_rvalid,
    input logic                 n_rready
);

  localparam int unsigned AgentB = AGENT_W / 8;
  localparam int unsigned NiB = NI_W / 8;
  localparam logic [5:0] AtopCompareC = 6'b110001;  // AXI5 AWATOP of AtomicCompare

  // Checks start after the first reset of their domain: before it, the state is the random
  // initial state of the simulation.
  bit   agent_rst_seen;
  bit   noc_rst_seen;
  logic agent_off;
  logic noc_off;

  initial agent_rst_seen = 1'b0;
  initial noc_rst_seen = 1'b0;

  always @(posedge agent_clk) begin
    if (agent_rst) agent_rst_seen <= 1'b1;
  end

  always @(posedge noc_clk) begin
    if (noc_rst) noc_rst_seen <= 1'b1;
  end

  assign agent_off = agent_rst || !agent_rst_seen || !agent_rst_in_n;
  assign noc_off   = noc_rst || !noc_rst_seen || !noc_rst_in_n;

  // ---------------------------------------------------------------------------------------------
  // Handshake stability
  // ---------------------------------------------------------------------------------------------
  property p_hold(valid, ready, payload);
    valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_agent_aw_hold :
  assert property (@(posedge agent_clk) disable iff (agent_off) p_hold(
      a_awvalid,
      a_awready,
      {
        a_awid, a_awaddr, a_awlen, a_awsize, a_awburst, a_awlock, a_awcache, a_awprot, a_awqos
      }
  ));
  a_agent_w_hold :
  assert property (@(posedge agent_clk) disable iff (agent_off) p_hold(
      a_wvalid, a_wready, {a_wdata, a_wstrb, a_wlast}
  ));
  a_agent_b_hold :
  assert property (@(posedge agent_clk) disable iff (agent_off) p_hold(
      a_bvalid, a_bready, {a_bid, a_bresp}
  ));
  a_agent_ar_hold :
  assert property (@(posedge agent_clk) disable iff (agent_off) p_hold(
      a_arvalid,
      a_arready,
      {
        a_arid, a_araddr, a_arlen, a_arsize, a_arburst, a_arlock, a_arcache, a_arprot, a_arqos
      }
  ));
  a_agent_r_hold :
  assert property (@(posedge agent_clk) disable iff (agent_off) p_hold(
      a_rvalid, a_rready, {a_rid, a_rdata, a_rresp, a_rlast}
  ));
  a_ni_aw_hold :
  assert property (@(posedge noc_clk) disable iff (noc_off) p_hold(
      n_awvalid,
      n_awready,
      {
        n_awid, n_awaddr, n_awlen, n_awsize, n_awburst, n_awlock, n_awcache, n_awprot, n_awqos
      }
  ));
  a_ni_w_hold :
  assert property (@(posedge noc_clk) disable iff (noc_off) p_hold(
      n_wvalid, n_wready, {n_wdata, n_wstrb, n_wlast}
  ));
  a_ni_b_hold :
  assert property (@(posedge noc_clk) disable iff (noc_off) p_hold(
      n_bvalid, n_bready, {n_bid, n_bresp}
  ));
  a_ni_ar_hold :
  assert property (@(posedge noc_clk) disable iff (noc_off) p_hold(
      n_arvalid,
      n_arready,
      {
        n_arid, n_araddr, n_arlen, n_arsize, n_arburst, n_arlock, n_arcache, n_arprot, n_arqos
      }
  ));
  a_ni_r_hold :
  assert property (@(posedge noc_clk) disable iff (noc_off) p_hold(
      n_rvalid, n_rready, {n_rid, n_rdata, n_rresp, n_rlast}
  ));

  // ---------------------------------------------------------------------------------------------
  // Reference: AXI beat addresses and the NI W beats of an agent burst
  // ---------------------------------------------------------------------------------------------
  function automatic longint unsigned beat_addr(longint unsigned addr, int unsigned len,
                                                int unsigned size, int unsigned burst,
                                                int unsigned i);
    longint unsigned bytes = 64'd1 << size;
    longint unsigned aligned = addr & ~(bytes - 1);
    longint unsigned wrap = bytes * (len + 1);
    longint unsigned base = addr & ~(wrap - 1);
    if (burst == 0) return addr;
    if (i == 0) return addr;
    if (burst == 2) return base + ((aligned + i * bytes - base) & (wrap - 1));
    return aligned + i * bytes;
  endfunction

  function automatic int unsigned ni_w_beats(longint unsigned addr, int unsigned len,
                                             int unsigned size, int unsigned burst,
                                             logic modifiable, logic lock, logic amo, logic cmp);
    int unsigned     n;
    longint unsigned a;
    longint unsigned prev;
    longint unsigned bytes = 64'd1 << size;
    if (AgentB == NiB) return len + 1;
    if (AgentB < NiB) begin
      if (!((burst == 1) && modifiable && !lock && !amo && (bytes <= AgentB))) return len + 1;
      n    = 0;
      prev = '1;
      for (int unsigned i = 0; i <= len; i++) begin
        a = beat_addr(addr, len, size, burst, i) / NiB;
        if (a != prev) n++;
        prev = a;
      end
      return n;
    end
    if (bytes <= NiB) return len + 1;
    // A single-beat AtomicCompare carries data on every lane of its size window (AXI5: compare
    // value at the address, swap value in the other half), whatever its address in the window.
    if (cmp && (len == 0)) return int'(bytes / NiB);
    n = 0;
    for (int unsigned i = 0; i <= len; i++) begin
      a = beat_addr(addr, len, size, burst, i) % bytes;
      n += int'((bytes - (a & ~longint'(NiB - 1))) / NiB);
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Agent side: W bursts against AW, R and B against outstanding requests
  // ---------------------------------------------------------------------------------------------
  int unsigned aw_len_q[$];  // agent AW lengths not yet matched with a W burst
  int unsigned w_burst_q[$];  // agent W bursts (beat counts) not yet matched
  int unsigned w_beats;
  int unsigned ni_exp_q[$];  // NI W beats expected per agent burst, in AW order
  int unsigned rd_len_q[int][$];  // per ID: lengths of outstanding agent reads
  int unsigned rd_beat[int];
  int unsigned wr_out[int];  // per ID: outstanding agent writes
  bit started_a;
  bit started_n;

  always @(posedge agent_clk) begin
    if (agent_rst) begin
      started_a = 1'b1;
      aw_len_q.delete();
      w_burst_q.delete();
      ni_exp_q.delete();
      rd_len_q.delete();
      rd_beat.delete();
      wr_out.delete();
      w_beats = 0;
    end else if (started_a) begin
      if (a_awvalid && a_awready) begin
        aw_len_q.push_back(int'(a_awlen));
        ni_exp_q.push_back(ni_w_beats(
                           a_awaddr,
                           a_awlen,
                           a_awsize,
                           a_awburst,
                           a_awcache[1],
                           a_awlock,
                           a_awatop != '0,
                           a_awatop == AtopCompareC
                           ));
        if (a_awatop[5]) begin
          rd_len_q[int'(a_awid)].push_back(
              (a_awatop == AtopCompareC) ? int'(a_awlen >> 1) : int'(a_awlen));
          if (!rd_beat.exists(int'(a_awid))) rd_beat[int'(a_awid)] = 0;
        end
        wr_out[int'(a_awid)] = wr_out.exists(int'(a_awid)) ? wr_out[int'(a_awid)] + 1 : 1;
      end
      if (a_wvalid && a_wready) begin
        w_beats++;
        if (a_wlast) begin
          w_burst_q.push_back(w_beats);
          w_beats = 0;
        end
      end
      while ((aw_len_q.size() > 0) && (w_burst_q.size() > 0)) begin
        a_agent_wlast :
        assert (!agent_rst_in_n || w_burst_q[0] == aw_len_q[0] + 1)
        else
          $error(
              "bsn_axi_adapter_chk: agent W burst of %0d beats for AWLEN %0d",
              w_burst_q[0],
              aw_len_q[0]
          );
        void'(aw_len_q.pop_front());
        void'(w_burst_q.pop_front());
      end
      if (a_arvalid && a_arready) begin
        rd_len_q[int'(a_arid)].push_back(int'(a_arlen));
        if (!rd_beat.exists(int'(a_arid))) rd_beat[int'(a_arid)] = 0;
      end
      if (a_rvalid && a_rready) begin
        a_agent_r_outstanding :
        assert (!agent_rst_in_n || (rd_len_q.exists(
            int'(a_rid)
        ) && (rd_len_q[int'(a_rid)].size() > 0)))
        else $error("bsn_axi_adapter_chk: agent R of ID %0h without an outstanding read", a_rid);
        if (rd_len_q.exists(int'(a_rid)) && (rd_len_q[int'(a_rid)].size() > 0)) begin
          a_agent_rlast :
          assert (!agent_rst_in_n || a_rlast == (rd_beat[int'(a_rid)] == rd_len_q[int'(a_rid)][0]))
          else
            $error(
                "bsn_axi_adapter_chk: agent RLAST %0b on beat %0d of ARLEN %0d, ID %0h",
                a_rlast,
                rd_beat[int'(a_rid)],
                rd_len_q[int'(a_rid)][0],
                a_rid
            );
          if (a_rlast) begin
            void'(rd_len_q[int'(a_rid)].pop_front());
            rd_beat[int'(a_rid)] = 0;
          end else begin
            rd_beat[int'(a_rid)]++;
          end
        end
      end
      if (a_bvalid && a_bready) begin
        a_agent_b_outstanding :
        assert (!agent_rst_in_n || (wr_out.exists(int'(a_bid)) && (wr_out[int'(a_bid)] > 0)))
        else $error("bsn_axi_adapter_chk: agent B of ID %0h without an outstanding write", a_bid);
        if (wr_out.exists(int'(a_bid)) && (wr_out[int'(a_bid)] > 0)) wr_out[int'(a_bid)]--;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // NI side: W beats per agent burst and per NI AW
  // ---------------------------------------------------------------------------------------------
  int unsigned n_aw_len_q [$];
  int unsigned n_w_burst_q[$];
  int unsigned n_w_beats;
  int unsigned n_acc;

  always @(posedge noc_clk) begin
    if (noc_rst) begin
      started_n = 1'b1;
      n_aw_len_q.delete();
      n_w_burst_q.delete();
      n_w_beats = 0;
      n_acc     = 0;
    end else if (started_n) begin
      if (n_awvalid && n_awready) begin
        n_aw_len_q.push_back(int'(n_awlen));
      end
      if (n_wvalid && n_wready) begin
        n_w_beats++;
        if (n_wlast) begin
          n_w_burst_q.push_back(n_w_beats);
          n_w_beats = 0;
        end
        n_acc++;
        if (ni_exp_q.size() > 0) begin
          a_ni_w_count :
          assert (!noc_rst_in_n || n_acc <= ni_exp_q[0])
          else
            $error(
                "bsn_axi_adapter_chk: %0d NI W beats for an agent burst of %0d", n_acc, ni_exp_q[0]
            );
          if (n_acc >= ni_exp_q[0]) begin
            a_ni_w_end :
            assert (!noc_rst_in_n || n_wlast)
            else
              $error(
                  "bsn_axi_adapter_chk: agent burst of %0d NI W beats ends without WLAST",
                  ni_exp_q[0]
              );
            void'(ni_exp_q.pop_front());
            n_acc = 0;
          end
        end
      end
      while ((n_aw_len_q.size() > 0) && (n_w_burst_q.size() > 0)) begin
        a_ni_wlast :
        assert (!noc_rst_in_n || n_w_burst_q[0] == n_aw_len_q[0] + 1)
        else
          $error(
              "bsn_axi_adapter_chk: NI W burst of %0d beats for AWLEN %0d",
              n_w_burst_q[0],
              n_aw_len_q[0]
          );
        void'(n_aw_len_q.pop_front());
        void'(n_w_burst_q.pop_front());
      end
    end
  end

  // Fields that no check reads (QoS, protection, data).
  logic unused_fields;
  assign unused_fields = ^{a_awprot, a_awqos, a_wdata, a_wstrb, a_bresp, a_arprot, a_arqos,
                           a_arsize, a_araddr, a_arburst, a_arlock, a_arcache, a_rdata, a_rresp,
                           n_awid, n_awaddr, n_awsize, n_awburst, n_awlock, n_awcache, n_awprot,
                           n_awqos, n_awatop, n_wdata, n_wstrb, n_bid, n_bresp, n_arid, n_araddr, n_arlen,
                           n_arsize, n_arburst, n_arlock, n_arcache, n_arprot, n_arqos, n_rid,
                           n_rdata, n_rresp, n_rlast};

endmodule
