// excl_adapters: exclusive accesses through the width adapters: every initiator whose port
// width differs from the flit width (edge-pair: initiator 1 through the downsizer, initiator 2
// through the upsizer), every size up to the port width and bursts up to 16 beats and 128 bytes,
// modifiable and non-modifiable (AxCACHE[1]), to every target: EXOKAY on R and B and memory
// updated; an ordinary write of another initiator between a pair: OKAY and memory unchanged;
// then two adapted initiators (or an adapted one and initiator 0) run increment loops on one
// counter (as excl_incr), checked for the exact final count.
// +excl_tgt_lo=<t> and +excl_tgt_hi=<t> run targets t_lo .. t_hi only (default all), so a long
// configuration can run its targets in separate test lines; together the lines cover every
// target.
class bsn_test_excl_adapters extends bsn_test_excl_base;
  int unsigned adapted[$];
  int unsigned tgt_lo;
  int unsigned tgt_hi;

  function new(bsn_top_env env);
    super.new("excl_adapters", env, 6);
  endfunction

  virtual function void configure();
    for (int unsigned i = 0; i < cfg.num_ini; i++)
    if (cfg.ini_bus_bytes(i) != cfg.tgt_bus_bytes()) adapted.push_back(i);
    if (adapted.size() == 0) bsn_tb_log::error(name, "no initiator with a width adapter");
    if (!$value$plusargs("excl_tgt_lo=%d", tgt_lo)) tgt_lo = 0;
    if (!$value$plusargs("excl_tgt_hi=%d", tgt_hi) || tgt_hi >= cfg.num_tgt)
      tgt_hi = cfg.num_tgt - 1;
    if (tgt_lo > tgt_hi)
      bsn_tb_log::error(name, $sformatf("empty target range %0d..%0d", tgt_lo, tgt_hi));
  endfunction

  task loops(int unsigned t, int unsigned a, int unsigned b, int unsigned n);
    tb_addr_t        addr = env.model.own_page(a, t) + tb_addr_t'(64 * 60);
    bsn_axi_txn      r;
    bit              ok;
    longint unsigned v0;
    longint unsigned v1;
    int unsigned     pair                                                  [2] = '{a, b};
    r = seq[a].directed(AXI_RD, addr, 0, 3'd2, 1'b0, 0);
    seq[a].run_one(r, ok);
    v0      = value_of(r, addr, 4);
    running = 0;
    foreach (pair[s]) begin
      automatic int unsigned ini = pair[s];
      automatic int unsigned slot = s;
      running++;
      fork
        begin
          for (int unsigned k = 0; k < n; k++) begin
            int unsigned tries = 0;
            forever begin
              bsn_axi_txn rr;
              bsn_axi_txn ww;
              excl_read(ini, addr, 0, 3'd2, 8'(slot), rr);
              ww = value_write(ini, addr, 4, (value_of(rr, addr, 4) + 1) & 64'hffff_ffff, 1'b1,
                               8'(slot));
              ww.cache = rr.cache;
              ww.prot = rr.prot;
              ww.qos = rr.qos;
              seq[ini].run_one(ww, ok);
              if (ww.bresp == RESP_EXOKAY_C) break;
              if (++tries >= 400) begin
                bsn_tb_log::error(name, $sformatf("initiator %0d: increment never succeeds", ini));
                break;
              end
              seq[ini].wait_cycles($urandom_range(3 * slot + 2));
            end
          end
          running--;
        end
      join_none
    end
    while (running != 0) noc_cycles(1);
    r = seq[b].directed(AXI_RD, addr, 0, 3'd2, 1'b0, 0);
    seq[b].run_one(r, ok);
    v1 = value_of(r, addr, 4);
    if (v1 != ((v0 + 2 * n) & 64'hffff_ffff))
      bsn_tb_log::error(name, $sformatf(
                        "target %0d: initiators %0d, %0d: counter %0d after %0d increments from %0d",
                        t,
                        a,
                        b,
                        v1,
                        2 * n,
                        v0
                        ));
  endtask

  virtual task body();
    make_seqs();
    foreach (adapted[x]) begin
      int unsigned i = adapted[x];
      int unsigned j = (i == 0) ? 1 : 0;
      for (int unsigned t = tgt_lo; t <= tgt_hi; t++) begin
        int unsigned slot = 0;
        for (int s = 0; s <= int'(max_size(i)); s++)
        for (int unsigned lg = 0; lg <= 4; lg++) begin
          bit         [7:0] len = 8'((1 << lg) - 1);
          bsn_axi_txn       r;
          bsn_axi_txn       w;
          tb_addr_t         page = env.model.own_page(i, t);
          if (((int'(len) + 1) << s) > 128) continue;
          if (slot % txns != 0 && lg != 0 && lg != 4) begin
            slot++;
            continue;
          end
          // Modifiable and non-modifiable pairs alternate; a write keeps its read's AxCACHE.
          excl_read(i, page + slot_ofs(slot % 32, len, 3'(s)), len, 3'(s), 8'(slot % 2), r,
                    (slot % 2 == 0) ? 4'b0011 : 4'b0000);
          excl_write(i, r, 1'b1, w);
          read_back(i, r);
          excl_read(i, r.addr, len, 3'(s), 8'(slot % 2), r, (slot % 2 == 0) ? 4'b0000 : 4'b0011);
          plain_write(j, r, 0);
          excl_write(i, r, 1'b0, w);
          read_back(i, r);
          slot++;
        end
      end
    end
    for (int unsigned t = tgt_lo; t <= tgt_hi; t++)
      loops(t, adapted[0], (adapted.size() > 1) ? adapted[1] : 0, txns);
  endtask
endclass
