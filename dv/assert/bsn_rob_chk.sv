// Bound checker of bsn_rob (bound into every instance by bsn_rob_bind.sv).
//
// AXI: R and B valid held and payload stable until the handshake; RLAST exactly once per read
// transaction, on its last beat (reference: per AXI ID, the queue of transaction lengths in
// allocation order, summed over the parts of split bursts, the youngest possibly still open);
// no R beat beyond the allocated beats of its ID, no B without an outstanding transaction.
// Release: no beat released twice, none before it arrived (or its slot expired: the response
// timeout completes the missing beats), none past the slot's length; no beat arrives for a slot
// after its expiry (the ingress drops the rest of its response).
// Network: one credit, on the flit's VC, in the cycle after each received flit, and no other
// credit; no beat received twice. Slots: allocation only while free_valid and only of a slot
// that the checker's own busy map holds free; the offer names a free slot; each slot retires
// once per allocation, on the direction and stream it was allocated with.
// Checks start after the first reset and are off while rst is high.
module bsn_rob_chk
  import bsn_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned FLIT_W  = 128,
    parameter int unsigned ID_W    = 8,
    parameter int unsigned STREAMS = 16
) (
    input logic                                       clk,
    input logic                                       rst,
    // Slot interface
    input logic                                       free_valid,
    input logic [$clog2(ENTRIES)-1:0]                 free_slot,
    input logic                                       alloc_valid,
    input logic                                       alloc_write,
    input logic [           ID_W-1:0]                 alloc_id,
    input logic [$clog2(STREAMS)-1:0]                 alloc_stream,
    input logic [      PKT_LEN_W-1:0]                 alloc_len,
    input logic                                       alloc_last,
    input logic                                       alloc_decerr,
    input logic                                       retire_r_valid,
    input logic [$clog2(STREAMS)-1:0]                 retire_r_stream,
    input logic                                       retire_b_valid,
    input logic [$clog2(STREAMS)-1:0]                 retire_b_stream,
    // Network input
    input logic                                       in_valid,
    input vc_t                                        in_vc,
    input logic                                       crd_valid,
    input vc_t                                        crd_vc,
    // AXI R and B
    input logic [           ID_W-1:0]                 rid,
    input logic [         FLIT_W-1:0]                 rdata,
    input logic [                1:0]                 rresp,
    input logic                                       rlast,
    input logic                                       rvalid,
    input logic                                       rready,
    input logic [           ID_W-1:0]                 bid,
    input logic [                1:0]                 bresp,
    input logic                                       bvalid,
    input logic                                       bready,
    // Internal events
    input logic                                       beat_valid,
    input logic [$clog2(ENTRIES)-1:0]                 beat_slot,
    input logic [     BEAT_OFS_W-1:0]                 beat_idx,
    input logic                                       rel_valid,
    input logic [$clog2(ENTRIES)-1:0]                 rel_slot,
    input logic [        ENTRIES-1:0][BEAT_OFS_W-1:0] rel_beat,
    input logic                                       free_r_valid,
    input logic [$clog2(ENTRIES)-1:0]                 free_r_slot,
    input logic                                       free_b_valid,
    input logic [$clog2(ENTRIES)-1:0]                 free_b_slot,
    // Response timeout: expiry of this cycle (one-hot or zero)
    input logic [        ENTRIES-1:0]                 expire_oh
);

  localparam int unsigned SlotW = $clog2(ENTRIES);
  localparam int unsigned StreamW = $clog2(STREAMS);
  localparam int unsigned NumIds = 1 << ID_W;

  bit                              reset_seen;
  // Checker's own slot state
  bit                              busy       [ENTRIES];
  bit                              is_write   [ENTRIES];
  logic        [      StreamW-1:0] stream_of  [ENTRIES];
  int unsigned                     beats_of   [ENTRIES];
  bit          [MAX_PKT_BEATS-1:0] arrived    [ENTRIES];
  bit          [MAX_PKT_BEATS-1:0] released   [ENTRIES];
  // Read transactions per AXI ID: total beats, in allocation order
  bit                              rd_open    [STREAMS];
  bit                              rd_done_q  [ NumIds] [$];
  int unsigned                     rd_txn_q   [ NumIds] [$];
  int unsigned                     rd_cnt     [ NumIds];
  int unsigned                     wr_txn_cnt [ NumIds];
  logic        [   BEAT_OFS_W-1:0] rel_b;
  bit                              alloc_en;

  initial reset_seen = 1'b0;

  assign alloc_en = alloc_valid && free_valid;
  assign rel_b    = rel_beat[rel_slot];

  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        busy[e] = 1'b0;
      end
      for (int unsigned s = 0; s < STREAMS; s++) begin
        rd_open[s] = 1'b0;
      end
      for (int unsigned i = 0; i < NumIds; i++) begin
        rd_txn_q[i].delete();
        rd_done_q[i].delete();
        rd_cnt[i]     = 0;
        wr_txn_cnt[i] = 0;
      end
    end else if (reset_seen) begin
      // Free offer and allocation
      if (free_valid) begin
        a_offer_free :
        assert (!busy[free_slot])
        else $error("bsn_rob_chk: offered slot %0d is busy", free_slot);
      end
      if (alloc_en) begin
        a_alloc_free :
        assert (!busy[free_slot])
        else $error("bsn_rob_chk: allocation of busy slot %0d", free_slot);
      end
      // Beats received and released
      if (beat_valid) begin
        a_beat_once :
        assert (busy[beat_slot] && !is_write[beat_slot] && !arrived[beat_slot][beat_idx])
        else $error("bsn_rob_chk: beat %0d of slot %0d not expected", beat_idx, beat_slot);
      end
      if (rel_valid) begin
        a_rel_arrived :
        assert (arrived[rel_slot][rel_b] ||
                (beat_valid && (beat_slot == rel_slot) && (beat_idx == rel_b)))
        else
          $error("bsn_rob_chk: beat %0d of slot %0d released before it arrived", rel_b, rel_slot);
        a_rel_once :
        assert (!released[rel_slot][rel_b])
        else $error("bsn_rob_chk: beat %0d of slot %0d released twice", rel_b, rel_slot);
        a_rel_len :
        assert (busy[rel_slot] && !is_write[rel_slot] && (int'(rel_b) < beats_of[rel_slot]))
        else $error("bsn_rob_chk: release of beat %0d of slot %0d out of range", rel_b, rel_slot);
        released[rel_slot][rel_b] = 1'b1;
      end
      if (beat_valid) begin
        arrived[beat_slot][beat_idx] = 1'b1;
      end
      // An expired read slot completes its missing beats locally.
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (expire_oh[e]) begin
          a_expire_busy :
          assert (busy[e])
          else $error("bsn_rob_chk: expiry of free slot %0d", e);
          if (!is_write[e]) begin
            arrived[e] = '1;
          end
        end
      end
      // R transactions: RLAST exactly on the last beat. The oldest transaction of an ID may
      // still be open (parts not yet allocated): then no beat of it is RLAST yet.
      if (rvalid && rready) begin
        a_r_outstanding :
        assert ((rd_txn_q[rid].size() != 0) && (rd_cnt[rid] < rd_txn_q[rid][0]))
        else $error("bsn_rob_chk: R beat for ID %0h without an allocated beat", rid);
        if (rd_txn_q[rid].size() != 0) begin
          rd_cnt[rid] = rd_cnt[rid] + 1;
          a_rlast :
          assert (rlast == (rd_done_q[rid][0] && (rd_cnt[rid] == rd_txn_q[rid][0])))
          else
            $error(
                "bsn_rob_chk: RLAST %0d on beat %0d of %0d, ID %0h",
                rlast,
                rd_cnt[rid],
                rd_txn_q[rid][0],
                rid
            );
          if (rd_done_q[rid][0] && (rd_cnt[rid] >= rd_txn_q[rid][0])) begin
            void'(rd_txn_q[rid].pop_front());
            void'(rd_done_q[rid].pop_front());
            rd_cnt[rid] = 0;
          end
        end
      end
      if (bvalid && bready) begin
        a_b_outstanding :
        assert (wr_txn_cnt[bid] != 0)
        else $error("bsn_rob_chk: B for ID %0h without a transaction", bid);
        if (wr_txn_cnt[bid] != 0) begin
          wr_txn_cnt[bid] = wr_txn_cnt[bid] - 1;
        end
      end
      // Retirement: the free request names a busy slot of the right direction
      if (free_r_valid) begin
        a_free_r :
        assert (busy[free_r_slot] && !is_write[free_r_slot] &&
                (retire_r_stream == stream_of[free_r_slot]) && retire_r_valid &&
                (released[free_r_slot] == ((MAX_PKT_BEATS)'((1 << beats_of[free_r_slot]) - 1))))
        else $error("bsn_rob_chk: read retirement of slot %0d is wrong", free_r_slot);
        busy[free_r_slot] = 1'b0;
      end
      if (free_b_valid) begin
        a_free_b :
        assert (busy[free_b_slot] && is_write[free_b_slot] &&
                (retire_b_stream == stream_of[free_b_slot]) && retire_b_valid)
        else $error("bsn_rob_chk: write retirement of slot %0d is wrong", free_b_slot);
        busy[free_b_slot] = 1'b0;
      end
      // Allocation bookkeeping (a slot is never freed and allocated in one cycle)
      if (alloc_en) begin
        busy[free_slot]      = 1'b1;
        is_write[free_slot]  = alloc_write;
        stream_of[free_slot] = alloc_stream;
        beats_of[free_slot]  = alloc_write ? 0 : int'(alloc_len) + 1;
        arrived[free_slot]   = (alloc_decerr && !alloc_write) ? '1 : '0;
        released[free_slot]  = '0;
        if (alloc_write) begin
          if (alloc_last) begin
            wr_txn_cnt[alloc_id] = wr_txn_cnt[alloc_id] + 1;
          end
        end else begin
          if (!rd_open[alloc_stream]) begin
            rd_txn_q[alloc_id].push_back(0);
            rd_done_q[alloc_id].push_back(1'b0);
            rd_open[alloc_stream] = 1'b1;
          end
          rd_txn_q[alloc_id][$] = rd_txn_q[alloc_id][$] + int'(alloc_len) + 1;
          if (alloc_last) begin
            rd_done_q[alloc_id][$] = 1'b1;
            rd_open[alloc_stream]  = 1'b0;
          end
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen); a_alloc_offer :
  assert property (alloc_valid |-> free_valid)
  else $error("bsn_rob_chk: alloc_valid without free_valid");
  a_r_hold :
  assert property (rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast}))
  else $error("bsn_rob_chk: R changed or dropped before the handshake");
  a_b_hold :
  assert property (bvalid && !bready |=> bvalid && $stable({bid, bresp}))
  else $error("bsn_rob_chk: B changed or dropped before the handshake");
  a_crd_flit :
  assert property (in_valid |=> crd_valid && (crd_vc == $past(in_vc)))
  else $error("bsn_rob_chk: no credit on the VC of the flit received one cycle earlier");
  a_crd_none :
  assert property (!in_valid |=> !crd_valid)
  else $error("bsn_rob_chk: credit without a received flit");
  a_retire_r_src :
  assert property (retire_r_valid |-> free_r_valid)
  else $error("bsn_rob_chk: retire_r without a slot free");
  a_retire_b_src :
  assert property (retire_b_valid |-> free_b_valid)
  else $error("bsn_rob_chk: retire_b without a slot free");

endmodule
