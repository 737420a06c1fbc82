// bsn_test_byp_base: base of the node-bypass tests (router document, node bypass and
// fault-aware routing; registers document, node bypass fault map; integration guide, node
// bypass).
// Function: the fault-map registers over APB (FAULT_MAP at 0x700, FAULT_STATUS at 0x704 with
// APPLIED 15:0, PENDING 16 and REFUSED 17, IRQ_STATUS.FAULT 11), a map change with its checks
// (accepted writes announced to the routing model of the router and NI flit checkers, PENDING
// until applied, APPLIED equal to the map written), rounds of random traffic of every
// initiator with a map change in the middle of the round, and a round wholly under the applied
// map in which every initiator must complete transactions. The model checks every data byte and
// response; the scoreboard the per-ID order; the checkers every hop under the map in force.
// Handshakes: APB through the environment's agent.
virtual class bsn_test_byp_base extends bsn_top_test;
  // Register offsets and fields (register package, from the register description).
  localparam bit [11:0] FAULT_MAP = bsn_regs_pkg::REG_FAULT_MAP;
  localparam bit [11:0] FAULT_STATUS = bsn_regs_pkg::REG_FAULT_STATUS;
  localparam int unsigned MAP_W = bsn_regs_pkg::FAULT_MAP_MAP_W;
  localparam int unsigned PENDING_B = bsn_regs_pkg::FAULT_STATUS_PENDING_LSB;
  localparam int unsigned REFUSED_B = bsn_regs_pkg::FAULT_STATUS_REFUSED_LSB;
  localparam int unsigned IRQ_FAULT_B = bsn_regs_pkg::IRQ_STATUS_FAULT_LSB;
  // APB polls of FAULT_STATUS before a pending change counts as never applied.
  int unsigned max_polls = 20000;
  int unsigned n_changes;  // map changes applied
  int unsigned n_refused;  // refusals seen as specified

  function new(string name, bsn_top_env env, int unsigned default_txns);
    super.new(name, env, default_txns);
  endfunction

  // ---- Registers ----
  task read_map(output bit [MAP_W-1:0] m);
    bit [31:0] d;
    bit        e;
    env.apb.read(FAULT_MAP, d, e);
    if (e) bsn_tb_log::error(name, "PSLVERR on a read of FAULT_MAP");
    m = d[MAP_W-1:0];
  endtask

  task read_status(output bit [MAP_W-1:0] applied, output bit pending, output bit refused);
    bit [31:0] d;
    bit        e;
    env.apb.read(FAULT_STATUS, d, e);
    if (e) bsn_tb_log::error(name, "PSLVERR on a read of FAULT_STATUS");
    applied = d[MAP_W-1:0];
    pending = d[PENDING_B];
    refused = d[REFUSED_B];
  endtask

  task clear_refused();
    bit e;
    env.apb.write(FAULT_STATUS, 32'(1) << REFUSED_B, e);
    if (e) bsn_tb_log::error(name, "PSLVERR on the REFUSED clear of FAULT_STATUS");
  endtask

  // Write map to FAULT_MAP; e is the PSLVERR. An accepted write is announced to the routing
  // model (the checkers take it when the fabric does); it must set PENDING.
  task write_map(bit [31:0] map, output bit e);
    env.apb.write(FAULT_MAP, map, e);
    if (!e) env.route.expect_map(64'(map[MAP_W-1:0]));
  endtask

  // Wait until no change is pending; APPLIED must then equal map, and the checkers' map is it.
  task wait_applied(bit [MAP_W-1:0] map);
    bit          [MAP_W-1:0] applied;
    bit                      pending;
    bit                      refused;
    int unsigned             polls = 0;
    do begin
      read_status(applied, pending, refused);
      polls++;
    end while (pending && polls < max_polls);
    if (pending) begin
      bsn_tb_log::error(name, $sformatf(
                        "fault map %h still pending after %0d status reads", map, polls));
      return;
    end
    if (applied != map)
      bsn_tb_log::error(name, $sformatf(
                        "FAULT_STATUS.APPLIED %h after the change to %h", applied, map));
    // The fabric applied the map while drained: no head of the old map is left.
    env.route.set_map(64'(map));
    env.route.next_valid = 1'b0;
    n_changes++;
  endtask

  // A map change that the register block must accept: PSLVERR low, FAULT_MAP reads it back.
  task change_map(bit [MAP_W-1:0] map);
    bit             e;
    bit [MAP_W-1:0] rb;
    write_map(32'(map), e);
    if (e) begin
      bsn_tb_log::error(name, $sformatf("FAULT_MAP write of %h refused (PSLVERR)", map));
      return;
    end
    read_map(rb);
    if (rb != map)
      bsn_tb_log::error(name, $sformatf("FAULT_MAP reads %h after writing %h", rb, map));
    wait_applied(map);
  endtask

  // A write the register block must refuse: PSLVERR, FAULT_MAP unchanged, REFUSED set (cleared
  // again), nothing announced.
  task expect_refused(bit [31:0] map, string why);
    bit             e;
    bit [MAP_W-1:0] m_old;
    bit [MAP_W-1:0] after;
    bit [MAP_W-1:0] applied;
    bit             pending;
    bit             refused;
    read_map(m_old);
    clear_refused();
    env.apb.write(FAULT_MAP, map, e);
    read_map(after);
    read_status(applied, pending, refused);
    if (!e) begin
      bsn_tb_log::error(name, $sformatf("FAULT_MAP write of %h (%s) accepted", map, why));
      // Keep the checkers in step with what the fabric will do.
      env.route.expect_map(64'(map[MAP_W-1:0]));
      return;
    end
    if (after != m_old)
      bsn_tb_log::error(
          name, $sformatf(
          "refused FAULT_MAP write of %h (%s) changed it from %h to %h", map, why, m_old, after));
    if (!refused)
      bsn_tb_log::error(name, $sformatf(
                        "FAULT_STATUS.REFUSED not set by the refused write of %h (%s)", map, why));
    else n_refused++;
    clear_refused();
    read_status(applied, pending, refused);
    if (refused) bsn_tb_log::error(name, "FAULT_STATUS.REFUSED not cleared by its W1C write");
  endtask

  // ---- Traffic ----
  // One round: every initiator runs n random transactions; if change is set, map is written
  // after a random delay while they run, and the round ends once the change is applied and
  // every transaction has completed.
  task round(int unsigned n, bit change, bit [MAP_W-1:0] map, int unsigned delay_max = 1500);
    bsn_top_traffic_seq seqs        [$];
    bit                 done = 1'b0;
    all_traffic(n, seqs);
    tune(seqs);
    fork
      begin
        run_seqs(seqs);
        done = 1'b1;
      end
    join_none
    if (change) begin
      noc_cycles($urandom_range(100, delay_max));
      if (done) bsn_tb_log::info(name, "traffic ended before the map change (raise +txns)");
      change_map(map);
    end
    while (!done) noc_cycles(1);
    env.wait_idle();
  endtask

  // Knobs of a round's sequences (a test may override).
  virtual function void tune(ref bsn_top_traffic_seq seqs[$]);
  endfunction

  // A round wholly under the applied map: every initiator must complete its n transactions
  // (the bypassed tile's too); counted from the scoreboard.
  task round_under_map(int unsigned n);
    int unsigned m_old = env.sb.n_rd + env.sb.n_wr;
    round(n, 1'b0, '0);
    if (env.sb.n_rd + env.sb.n_wr - m_old < n * cfg.num_ini)
      bsn_tb_log::error(name, $sformatf(
                        "only %0d of %0d transactions completed under map %h",
                        env.sb.n_rd + env.sb.n_wr - m_old,
                        n * cfg.num_ini,
                        env.route.get_map()
                        ));
  endtask

  // Node of a failed router: the tile of initiator i, or of target t.
  function int unsigned ini_node(int unsigned i);
    return cfg.ini_nodes[i];
  endfunction

  function int unsigned tgt_node(int unsigned t);
    return cfg.tgt_nodes[t];
  endfunction

  // Heads the router checkers saw under a failed router, deliveries on a bypass port and layer
  // changes: with a bypassed tile that has traffic, none may be zero.
  function void check_bypass_seen(bit need_delivery);
    bsn_link_pkg::bsn_link_hop_chk hc = bsn_link_pkg::bsn_link_hop_chk::get();
    $display(
        "%s",
        $sformatf(
            {"MEASURE %s %0d map changes; %0d heads checked under a failed router, %0d delivered ",
             "on a bypass port, %0d layer changes; %0d refusals"}, name, n_changes, hc.byp_heads,
              hc.byp_deliveries, hc.layer_turns, n_refused));
    if (hc.byp_heads == 0) bsn_tb_log::error(name, "no head was routed under a failed router");
    if (need_delivery && hc.byp_deliveries == 0)
      bsn_tb_log::error(name, "no packet was delivered to a bypassed NI");
  endfunction

  // The test ends with every router in service.
  task restore();
    if (env.route.get_map() != 0) change_map('0);
  endtask
endclass
