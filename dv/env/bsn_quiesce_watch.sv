// bsn_quiesce_watch: checks that a quiesced fabric is silent on its AXI ports.
// Function: a listener of every initiator and target monitor. While the Q-Channel monitor reports
// Q_STOPPED the fabric has drained (every NI idle) and the initiator NIs hold new requests: no
// handshake of any channel at a target port, and none at an initiator port whose width and
// clock adapter is bypassed (synchronous, at the flit width: the port is the NI's own). At an
// initiator port behind an adapter, the adapter is not part of the drain (integration guide,
// fabric quiesce): its FIFOs may still take requests and hand out responses there. Each
// forbidden event is an error with the port and the channel. It also counts the address
// handshakes seen at initiator ports in Q_REQUEST (the NIs take requests until the hold, a few
// cycles after QREQn falls) and the response handshakes there (transactions completing); at a
// direct port an address handshake later than hold_lat cycles into Q_REQUEST is an error.
// Latency: none (called in the handshake cycle). Handshakes: observes only.
class bsn_quiesce_watch extends bsn_axi_listener;
  string name = "quiesce_watch";
  bsn_qch_mon qmon;
  int unsigned n_stopped_events;
  int unsigned n_req_addr;  // address handshakes at initiator ports in Q_REQUEST
  int unsigned n_req_rsp;  // R beats and B at initiator ports in Q_REQUEST
  bit direct[];  // per initiator: the port is the NI's own (adapter bypassed)
  // Cycles from QREQn low at the port to AxREADY low at a direct port: two synchronizer flops,
  // the cycle to DRAIN, the hold register and AxREADY's register, with one cycle of margin for
  // the asynchronous QREQn.
  int unsigned hold_lat = 6;
  int unsigned n_late_addr;  // address handshakes at direct ports later than that in Q_REQUEST

  function new(bsn_qch_mon qmon, bsn_noc_cfg cfg);
    this.qmon = qmon;
    direct    = new[cfg.num_ini];
    foreach (direct[i]) direct[i] = cfg.ini_sync(i) && cfg.ini_bus_bytes(i) == cfg.flit_w / 8;
  endfunction

  protected function void event_seen(bsn_axi_mon m, string ch, bit is_addr);
    if (qmon.state == Q_STOPPED && (m.is_target || direct[m.port])) begin
      n_stopped_events++;
      bsn_tb_log::error(name, $sformatf(
                        "%s %0d: %s handshake while the fabric is quiesced (Q_STOPPED)",
                        m.is_target ? "target" : "initiator",
                        m.port,
                        ch
                        ));
    end else if (qmon.state == Q_REQUEST && !m.is_target) begin
      if (is_addr) n_req_addr++;
      else n_req_rsp++;
      if (is_addr && direct[m.port] && qmon.in_state_cycles() > hold_lat) begin
        n_late_addr++;
        bsn_tb_log::error(name, $sformatf(
                          "initiator %0d: %s handshake %0d cycles into the drain (hold after %0d)",
                          m.port,
                          ch,
                          qmon.in_state_cycles(),
                          hold_lat
                          ));
      end
    end
  endfunction

  virtual function void on_aw(bsn_axi_mon m, bsn_axi_txn t);
    event_seen(m, "AW", 1'b1);
  endfunction

  virtual function void on_ar(bsn_axi_mon m, bsn_axi_txn t);
    event_seen(m, "AR", 1'b1);
  endfunction

  virtual function void on_w_beat(bsn_axi_mon m, bsn_axi_txn t, int unsigned beat);
    event_seen(m, "W", 1'b0);
  endfunction

  virtual function void on_r(bsn_axi_mon m, tb_id_t id, tb_data_t data, bit [1:0] resp, bit last);
    event_seen(m, "R", 1'b0);
  endfunction

  virtual function void on_b(bsn_axi_mon m, tb_id_t id, bit [1:0] resp);
    event_seen(m, "B", 1'b0);
  endfunction
endclass
