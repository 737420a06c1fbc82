// Test pslverr: every word offset of the 4 KB window outside the map (the offsets reserved for
// units not built included) returns PSLVERR on a read and on a write, in ascending order and
// again in random order with all-ones data; those writes change nothing (every register, irq
// and tgt_lo_cap compared afterwards, with an error held, the interrupt raised and non-reset
// values in the RW registers, so that a write decoded onto a mapped register shows). Mapped
// offsets, read and written, never return PSLVERR (the monitor checks every transfer of every
// test); the number of PSLVERR responses must equal the number of unmapped transfers.
class bsn_regblock_tb_test_pslverr extends bsn_regblock_tb_test;
  function new(bsn_regblock_tb_env env);
    super.new(env, "pslverr");
  endfunction

  task unmapped_access(logic [11:0] addr, bit write, logic [31:0] data, logic [3:0] strb,
                       ref int unsigned n);
    bsn_regblock_tb_apb_txn t;
    t = new(write, addr, data, strb);
    env.access(t);
    n++;
    if (t.slverr !== 1'b1) begin
      tb_error($sformatf(
               "unmapped %s at %h: PSLVERR %b", pick(write, "write", "read"), addr, t.slverr),
               "unmapped");
    end
  endtask

  virtual task body();
    decerr_event_t        e;
    longint               ts;
    int unsigned          n_unmapped;
    int unsigned          n_err_before;
    int unsigned          n_words;
    logic          [11:0] order        [$];
    n_words = 0;
    // State that a stray write would disturb.
    foreach (env.map.regs[i]) begin
      if (env.map.regs[i].access == ACC_RW) env.write_reg(env.map.regs[i].name, $urandom | 1);
    end
    env.err.send_one($urandom_range(cfg.num_ini - 1, 0), e, ts);
    env.settle();
    env.align_apb();
    env.check_all_regs("before the unmapped accesses");
    env.check_irq("before the unmapped accesses");
    n_err_before = env.mon.n_slverr;
    n_unmapped   = 0;
    // Ascending: read, then write random data with random strobes.
    for (int w = 0; w < APB_WORDS; w++) begin
      logic [11:0] a;
      a = 12'(w * 4);
      if (env.map.is_mapped(a)) continue;
      n_words++;
      order.push_back(a);
      unmapped_access(a, 1'b0, '0, 4'h0, n_unmapped);
      unmapped_access(a, 1'b1, $urandom, chance(50) ? 4'hf : 4'($urandom), n_unmapped);
    end
    // Random order, all ones, all strobes.
    order.shuffle();
    foreach (order[i]) unmapped_access(order[i], 1'b1, '1, 4'hf, n_unmapped);
    tb_info($sformatf(
            "%0d unmapped word offsets, %0d mapped, %0d unmapped transfers",
            n_words,
            env.map.regs.size(),
            n_unmapped
            ));
    if (n_words + env.map.regs.size() != APB_WORDS) tb_error("word offsets do not add up");
    if (env.mon.n_slverr - n_err_before != n_unmapped) begin
      tb_error($sformatf(
               "%0d PSLVERR responses for %0d unmapped transfers",
               env.mon.n_slverr - n_err_before,
               n_unmapped
               ));
    end
    env.settle();
    env.align_apb();
    env.check_all_regs("after the unmapped accesses");
    env.check_irq("after the unmapped accesses");
    check_log(1'b1, e, 1, "after the unmapped accesses");
    // Mapped offsets: read each, write RW registers with their own value, W1C with zero, RO
    // with random data; none may return PSLVERR (checked by the monitor).
    n_err_before = env.mon.n_slverr;
    foreach (env.map.regs[i]) begin
      bsn_regblock_tb_reg        r;
      logic               [31:0] d;
      r = env.map.regs[i];
      env.read_reg(r.name, d);
      case (r.access)
        ACC_RW:  env.write_reg(r.name, env.model.rw_val[r.name]);
        ACC_W1C: env.write_reg(r.name, '0);
        default: env.write_reg(r.name, $urandom);
      endcase
    end
    if (env.mon.n_slverr != n_err_before) tb_error("PSLVERR on a mapped offset");
  endtask
endclass
