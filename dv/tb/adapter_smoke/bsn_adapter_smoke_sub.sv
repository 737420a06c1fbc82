// AXI4 subordinate memory model on the NI side of the adapter bring-up test.
//
// Takes any legal AXI4 burst of its bus width (checked: size, WRAP length and alignment, 4 KB
// page), writes the bytes whose strobes are set (a strobe outside the beat's byte lanes is an
// error), returns B after the last W beat and R beats from its memory. With stress set it
// backpressures at random, answers the outstanding requests of different IDs in random order and
// interleaves R beats of different IDs; without it, it is always ready and answers at once, in
// order. Addresses from DECERR_BASE up answer DECERR and are neither written nor read. Counts the
// W and R beats and the cycles they span, for the throughput measurement.
module bsn_adapter_smoke_sub #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned ID_W   = 4
) (
    input logic          clk,
    input logic          rst,
    input bit            stress,
          bsn_axi_if.sub axi
);
  import bsn_adapter_smoke_pkg::*;

  localparam int unsigned Bytes = DATA_W / 8;

  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     size;
    int unsigned     burst;
    int unsigned     beat;
    int unsigned     resp;
  } burst_t;

  byte unsigned    mem          [longint unsigned];
  burst_t          aw_q         [$];
  burst_t          b_pend       [$];
  burst_t          rd_pend      [$];
  bit              b_busy;
  bit              r_busy;
  int              r_cur;
  // Throughput measurement (cycles of clk).
  longint unsigned cycle;
  longint unsigned w_beats;
  longint unsigned w_first;
  longint unsigned w_last_cycle;
  longint unsigned r_beats;
  longint unsigned r_first;
  longint unsigned r_last_cycle;
  // Zero-load latency measurement: first AR valid seen and first R valid driven (time).
  realtime         t_ar_seen;
  realtime         t_r_out;

  function automatic byte unsigned mem_rd(longint unsigned a);
    return mem.exists(a) ? mem[a] : init_byte(a);
  endfunction

  function automatic int unsigned resp_of(longint unsigned addr, bit lock);
    if (addr >= DECERR_BASE) return RESP_DECERR;
    return lock ? RESP_EXOKAY : RESP_OKAY;
  endfunction

  function automatic void check_req(string ch, longint unsigned addr, int unsigned len,
                                    int unsigned size, int unsigned burst);
    longint unsigned bytes = 64'd1 << size;
    if (bytes > Bytes) fail($sformatf("%m: %s size %0d above the bus width", ch, size));
    if (burst == 3) fail($sformatf("%m: %s reserved burst type", ch));
    if (burst == BURST_WRAP) begin
      if (!(len inside {1, 3, 7, 15})) fail($sformatf("%m: %s WRAP length %0d", ch, len + 1));
      if ((addr & (bytes - 1)) != 0) fail($sformatf("%m: %s WRAP address %0h unaligned", ch, addr));
    end
    if ((burst == BURST_INCR) && ((((addr & ~(bytes - 1)) + (len + 1) * bytes - 1) >> 12)
                                  != (addr >> 12)))
      fail($sformatf("%m: %s INCR burst at %0h len %0d size %0d crosses 4 KB", ch, addr, len, size
           ));
  endfunction

  // Index in rd_pend (or b_pend) of a random entry that is the oldest of its ID.
  function automatic int pick(ref burst_t q[$], input bit random_order);
    int cand[$];
    bit seen[int unsigned];
    for (int i = 0; i < q.size(); i++) begin
      if (!seen.exists(q[i].id)) begin
        seen[q[i].id] = 1'b1;
        cand.push_back(i);
      end
    end
    if (cand.size() == 0) return -1;
    return random_order ? cand[$urandom_range(cand.size()-1, 0)] : cand[0];
  endfunction

  // -----------------------------------------------------------------------------------------------
  // AW, W, B
  // -----------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.bvalid  <= 1'b0;
      aw_q.delete();
      b_pend.delete();
      b_busy  = 1'b0;
      cycle   = 0;
      w_beats = 0;
    end else begin
      cycle++;
      if (axi.awvalid && axi.awready) begin
        burst_t b;
        b = '{
            id: int'(axi.awid),
            addr: axi.awaddr,
            len: axi.awlen,
            size: axi.awsize,
            burst: axi.awburst,
            beat: 0,
            resp: resp_of(axi.awaddr, axi.awlock)
        };
        check_req("AW", b.addr, b.len, b.size, b.burst);
        aw_q.push_back(b);
      end
      if (axi.wvalid && axi.wready) begin
        longint unsigned a;
        int unsigned     lo;
        int unsigned     hi;
        if (aw_q.size() == 0) begin
          fail($sformatf("%m: W beat accepted without an AW"));
        end else begin
          a = beat_addr(aw_q[0].addr, aw_q[0].len, aw_q[0].size, aw_q[0].burst, aw_q[0].beat);
          beat_lanes(a, aw_q[0].size, Bytes, lo, hi);
          for (int unsigned k = 0; k < Bytes; k++) begin
            if (axi.wstrb[k] && ((k < lo) || (k > hi)))
              fail($sformatf("%m: WSTRB lane %0d outside lanes %0d..%0d at %0h", k, lo, hi, a));
            if (axi.wstrb[k] && (k >= lo) && (k <= hi) && (aw_q[0].resp != RESP_DECERR))
              mem[(a&~longint'(Bytes-1))+k] = axi.wdata[k*8+:8];
          end
          if (axi.wlast != (aw_q[0].beat == aw_q[0].len))
            fail($sformatf(
                 "%m: WLAST %0b on beat %0d of len %0d", axi.wlast, aw_q[0].beat, aw_q[0].len));
          if (w_beats == 0) w_first = cycle;
          w_beats++;
          w_last_cycle = cycle;
          if (aw_q[0].beat == aw_q[0].len) begin
            b_pend.push_back(aw_q[0]);
            void'(aw_q.pop_front());
          end else begin
            aw_q[0].beat++;
          end
        end
      end
      if (axi.bvalid && axi.bready) b_busy = 1'b0;
      if (!b_busy && (b_pend.size() > 0) && (!stress || ($urandom_range(3, 0) == 0))) begin
        int i;
        i = pick(b_pend, stress);
        axi.bid   <= ID_W'(b_pend[i].id);
        axi.bresp <= 2'(b_pend[i].resp);
        b_pend.delete(i);
        b_busy = 1'b1;
      end
      axi.bvalid  <= b_busy;
      axi.awready <= !stress || ($urandom_range(3, 0) != 0);
      // W only after its AW, as the NI does.
      axi.wready  <= (aw_q.size() > 0) && (!stress || ($urandom_range(3, 0) != 0));
    end
  end

  // -----------------------------------------------------------------------------------------------
  // AR, R
  // -----------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      axi.arready <= 1'b0;
      axi.rvalid  <= 1'b0;
      rd_pend.delete();
      r_busy    = 1'b0;
      r_cur     = -1;
      r_beats   = 0;
      t_ar_seen = 0;
      t_r_out   = 0;
    end else begin
      if (axi.arvalid && (t_ar_seen == 0)) t_ar_seen = $realtime;
      if (axi.rvalid && (t_r_out == 0)) t_r_out = $realtime;
      if (axi.arvalid && axi.arready) begin
        burst_t b;
        b = '{
            id: int'(axi.arid),
            addr: axi.araddr,
            len: axi.arlen,
            size: axi.arsize,
            burst: axi.arburst,
            beat: 0,
            resp: resp_of(axi.araddr, axi.arlock)
        };
        check_req("AR", b.addr, b.len, b.size, b.burst);
        rd_pend.push_back(b);
      end
      if (axi.rvalid && axi.rready) begin
        r_busy = 1'b0;
        if (r_beats == 0) r_first = cycle;
        r_beats++;
        r_last_cycle = cycle;
        if (rd_pend[r_cur].beat == rd_pend[r_cur].len) begin
          rd_pend.delete(r_cur);
          r_cur = -1;
        end else begin
          rd_pend[r_cur].beat++;
        end
      end
      if (!r_busy && (rd_pend.size() > 0) && (!stress || ($urandom_range(3, 0) != 0))) begin
        longint unsigned              a;
        int unsigned                  lo;
        int unsigned                  hi;
        logic            [DATA_W-1:0] d;
        // Without interleaving a burst runs to its end; with it, any ID's oldest burst may go.
        if ((r_cur < 0) || (stress && ($urandom_range(1, 0) == 0))) r_cur = pick(rd_pend, stress);
        a = beat_addr(
          rd_pend[r_cur].addr,
          rd_pend[r_cur].len,
          rd_pend[r_cur].size,
          rd_pend[r_cur].burst,
          rd_pend[r_cur].beat
        );
        beat_lanes(a, rd_pend[r_cur].size, Bytes, lo, hi);
        for (int unsigned k = 0; k < Bytes; k++) begin
          d[k*8+:8] = ((k >= lo) && (k <= hi) && (rd_pend[r_cur].resp != RESP_DECERR)) ?
              mem_rd((a & ~longint'(Bytes - 1)) + k) : 8'($urandom);
        end
        axi.rid   <= ID_W'(rd_pend[r_cur].id);
        axi.rdata <= d;
        axi.rresp <= 2'(rd_pend[r_cur].resp);
        axi.rlast <= (rd_pend[r_cur].beat == rd_pend[r_cur].len);
        r_busy = 1'b1;
      end
      axi.rvalid  <= r_busy;
      axi.arready <= !stress || ($urandom_range(3, 0) != 0);
    end
  end

endmodule
