// excl_overtake: an exclusive pair whose write is followed at once by the next exclusive read of
// the same thread. Each initiator, on every target, with AXI ID 0: exclusive read of 64 bytes in
// narrow beats where the port allows (a long write packet), its exclusive write, sent without
// waiting for the B, then at once an exclusive read of another 128-byte block, and its write.
// AXI orders no read after a write, so the second read can reach the target before the first
// write and move the thread's reservation; the model holds the read until that write has
// completed, and both writes must then return EXOKAY (AMBA AXI4, exclusive accesses), checked
// here and by the scoreboard, with memory updated (read back).
class bsn_test_excl_overtake extends bsn_test_excl_base;
  function new(bsn_top_env env);
    super.new("excl_overtake", env, 8);
  endfunction

  // Long VALID stalls now and then on every manager channel, so that the first W beat of a write
  // (which its header waits for at the initiator NI) often comes well after the next AR.
  virtual function void configure();
    foreach (env.ini[i]) begin
      env.ini[i].tim.valid_stall_pml = 300;
      env.ini[i].tim.stall_min       = 20;
      env.ini[i].tim.stall_max       = 80;
    end
  endfunction

  virtual task body();
    make_seqs();
    for (int unsigned i = 0; i < ini_max; i++)
      for (int unsigned t = 0; t < cfg.num_tgt; t++)
        for (int unsigned k = 0; k < txns; k++) begin
          // 64 bytes in beats of 4 bytes where the port has them (16 beats), else 8 bytes.
          bit         [2:0] size = (max_size(i) >= 3'd2) ? 3'd2 : max_size(i);
          bit         [7:0] len = 8'((64 >> size) - 1);
          tb_addr_t         page = env.model.own_page(i, t);
          bsn_axi_txn       r1;
          bsn_axi_txn       w1;
          bsn_axi_txn       r2;
          bsn_axi_txn       w2;
          bit               ok;
          if (len > 8'd15) begin
            size = 3'd3;
            len  = 8'd7;
          end
          excl_read(i, page + slot_ofs(2 * k, len, size), len, size, 8'd0, r1);
          w1       = seq[i].directed(AXI_WR, r1.addr, r1.len, r1.size, 1'b1, r1.id);
          w1.cache = r1.cache;
          w1.prot  = r1.prot;
          w1.qos   = r1.qos;
          seq[i].place(w1, ok, 1'b1);
          if (!ok) begin
            bsn_tb_log::error(name, $sformatf("initiator %0d: %s not admitted", i, w1.sprint()));
            continue;
          end
          seq[i].send_one(w1);
          excl_read(i, page + slot_ofs(2 * k + 1, len, size), len, size, 8'd0, r2);
          seq[i].wait_done(w1);
          check_b(i, w1, 1'b1);
          excl_write(i, r2, 1'b1, w2);
          read_back(i, r1);
          read_back(i, r2);
        end
  endtask
endclass
