// byp_smoke: bring-up check of node bypass, written by the designer to debug the RTL (the
// independent node-bypass tests are written from the specification by another engineer). For
// every router of the configuration in turn, the test writes FAULT_MAP with that router's bit,
// polls FAULT_STATUS until the map is applied, and runs random reads and writes from every
// initiator; the model checks every transaction (node bypass changes no AXI result). It also
// checks one refusal: a two-bit map returns PSLVERR, leaves FAULT_MAP unchanged and sets
// REFUSED. At the end it writes the empty map.
class bsn_test_byp_smoke extends bsn_top_test;
  localparam int unsigned POLLS = 20000;

  function new(bsn_top_env env);
    super.new("byp_smoke", env, 12);
  endfunction

  virtual function void configure();
    foreach (env.tgt[t]) begin
      env.tgt[t].knobs.lat_min = 0;
      env.tgt[t].knobs.lat_max = 20;
      env.tgt[t].knobs.order   = SUB_ORDER_RANDOM;
    end
  endfunction

  // Writes map; expects PSLVERR as refused says. Returns the PSLVERR seen.
  task write_map(bit [31:0] map, bit refused);
    bit e;
    env.apb.write(bsn_regs_pkg::REG_FAULT_MAP, map, e);
    if (e != refused)
      bsn_tb_log::error(name, $sformatf(
                        "FAULT_MAP write %h: PSLVERR %0d, expected %0d", map, e, refused));
  endtask

  // Polls FAULT_STATUS until PENDING is 0 and APPLIED equals map.
  task wait_applied(bit [31:0] map);
    bit [31:0] st;
    bit        e;
    for (int unsigned k = 0; k < POLLS; k++) begin
      env.apb.read(bsn_regs_pkg::REG_FAULT_STATUS, st, e);
      if (!st[bsn_regs_pkg::FAULT_STATUS_PENDING_LSB] && (st[15:0] == map[15:0])) return;
    end
    bsn_tb_log::error(name, $sformatf(
                      "map %h not applied after %0d polls (status %h)", map, POLLS, st));
  endtask

  task check_refusals(bit [31:0] map);
    bit [31:0] v;
    bit        e;
    // Two bits: refused, map unchanged, REFUSED set; then cleared.
    write_map(32'h3, 1'b1);
    env.apb.read(bsn_regs_pkg::REG_FAULT_MAP, v, e);
    if (v != map)
      bsn_tb_log::error(name, $sformatf("FAULT_MAP %h after refusal, expected %h", v, map));
    env.apb.read(bsn_regs_pkg::REG_FAULT_STATUS, v, e);
    if (!v[bsn_regs_pkg::FAULT_STATUS_REFUSED_LSB])
      bsn_tb_log::error(name, "REFUSED not set after a refused write");
    env.apb.write(bsn_regs_pkg::REG_FAULT_STATUS, 32'(1) << bsn_regs_pkg::FAULT_STATUS_REFUSED_LSB,
                  e);
  endtask

  virtual task body();
    int unsigned nodes = cfg.num_nodes;
    check_refusals(32'h0);
    for (int unsigned n = 0; n <= nodes; n++) begin
      bsn_top_traffic_seq        seqs[$];
      bit                 [31:0] map;
      map = (n < nodes) ? (32'(1) << n) : 32'h0;
      write_map(map, 1'b0);
      wait_applied(map);
      bsn_tb_log::info(name, $sformatf("map %h applied", map));
      all_traffic(txns, seqs);
      foreach (seqs[i]) seqs[i].write_pct = 50;
      run_seqs(seqs);
      env.wait_idle();
    end
  endtask
endclass
