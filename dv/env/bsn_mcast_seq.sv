// bsn_mcast_seq: random traffic of one initiator mixed with multicast writes.
// Function: num_txns transactions; each is, with mcast_pct, a multicast write into the slot of
// a group drawn from groups (random offset in the slot, the initiator's ID range, one to the
// packet limit of beats at the flit width, every lane of the transfer strobed), otherwise an
// ordinary random read or write as bsn_top_traffic_seq makes it. Multicast writes and the
// others share the ID range, so the scoreboard sees multicast B in order among the initiator's
// writes of each ID. The model admits each one before it is sent (a write of a line with an
// outstanding multicast waits).
class bsn_mcast_seq extends bsn_top_traffic_seq;
  int unsigned mcast_pct = 50;
  int unsigned groups[$];  // groups to write, empty: every group

  function new(string name, bsn_axi_mgr_agent agent, bsn_fabric_model model, int unsigned ini,
               int unsigned bus_bytes);
    super.new(name, agent, model, ini, bus_bytes);
  endfunction

  // A multicast write of this initiator to group g within the packet limit: a transfer at the
  // port's width, of as many beats as fit the limit at the flit width.
  function bsn_axi_txn make_mcast(int unsigned g);
    bsn_mcast_model mc = model.mcast;
    int unsigned    bus = proto.bus_bytes;
    int unsigned    lim_bytes = mc.max_ni_beats * mc.flit_bytes;
    int unsigned    sz = (bus < lim_bytes) ? bus : lim_bytes;
    int unsigned    beats = lim_bytes / sz;
    int unsigned    n = $urandom_range(beats, 1);
    tb_addr_t       slot = tb_addr_t'(1) << mc.slot_log2;
    tb_addr_t       ofs;
    bsn_axi_txn     t;
    // A start aligned to the bytes of the whole transfer (one packet, no flit-word crossing).
    ofs = (tb_addr_t'({$urandom(), $urandom()}) % (slot / 64)) * 64;
    t = directed(
        AXI_WR,
        mc.slot_base(
            g
        ) + ofs,
        8'(n - 1),
        3'(bsn_axi_txn::clog2_bytes(
            sz
        )),
        1'b0,
        8'($urandom_range(
            proto.id_hi, proto.id_lo))
    );
    t.cache = 4'b0011;
    return t;
  endfunction

  virtual task body();
    for (int unsigned k = 0; k < num_txns && !stop; k++) begin
      bsn_axi_txn t;
      bit         ok;
      wait_room();
      if (stop) break;
      if ($urandom_range(99) < mcast_pct) begin
        int unsigned g = (groups.size() != 0) ? groups[$urandom_range(
            groups.size()-1
        )] : $urandom_range(
            model.mcast.num_groups - 1
        );
        t = make_mcast(g);
        place(t, ok, 1'b1);
      end else begin
        t = make(($urandom_range(99) < write_pct) ? AXI_WR : AXI_RD);
        place(t, ok);
      end
      if (ok) send_one(t);
      if (gap_max != 0) wait_cycles($urandom_range(gap_max));
    end
  endtask
endclass
