// b_gather: write slots that gather more than one B response (a multicast write: one response
// per destination, all with the slot's tag). Directed: single-beat writes with a B count of 2, 3,
// 4, 10 and 16 whose responses carry chosen codes, each case alone, so that the one B must be the
// worst code (DECERR over SLVERR over OKAY) and must not come before the last response; then, on
// one ID, a gathered write whose responses are held, a unicast write and a second gathered write
// behind it with their responses first: the three B come in AXI order, the first only after its
// last response (responses of the held write released spread over 60 cycles). Then random
// traffic with a quarter of the single-part writes gathering 2..16 responses, mixed with reads,
// split writes and local DECERR writes. Expected codes are merged by the scoreboard from the
// codes the network model chose.
class bsn_rob_tb_test_b_gather extends bsn_rob_tb_test;
  function new(bsn_rob_tb_env env);
    super.new(env, "b_gather");
  endfunction

  virtual function void configure();
    cfg.num_txns      = 800;
    cfg.num_ids       = 6;
    cfg.write_pct     = 60;
    cfg.max_beats     = 40;
    cfg.decerr_pct    = 5;
    cfg.gather_pct    = 25;
    cfg.bcnt_max      = 16;
    cfg.rsp_delay_max = 150;
    cfg.max_cycles    = 2000000;
  endfunction

  // One single-beat write of ID id gathering the given codes (one response each).
  function bsn_rob_tb_txn gathered(int unsigned id, bit [1:0] codes[$]);
    bsn_rob_tb_txn t;
    t                        = env.dir_txn(1'b1, id, 1, 1'b0);
    t.parts[0].bcnt          = codes.size();
    t.parts[0].forced_wresps = codes;
    return t;
  endfunction

  task merge_case(bit [1:0] codes[$], bit [1:0] exp);
    bsn_rob_tb_txn t;
    t = gathered(1, codes);
    env.send(t);
    wait_done(t);
    // The scoreboard compared BRESP with the merge of the codes sent; the case table gives the
    // worst code of the case.
    if (t.parts[0].exp_wresp() != exp) begin
      tb_error($sformatf(
               "b_gather: case of %0d responses merged to %s, the table says %s",
               codes.size(),
               resp_name(
                   t.parts[0].exp_wresp()
               ),
               resp_name(
                   exp
               )
               ));
    end
  endtask

  task order_case(int unsigned id);
    bsn_rob_tb_txn g1;
    bsn_rob_tb_txn u2;
    bsn_rob_tb_txn g3;
    g1      = gathered(id, '{RESP_OKAY, RESP_SLVERR, RESP_OKAY});
    g1.hold = 1'b1;
    u2      = env.dir_txn(1'b1, id, 4, 1'b0);
    g3      = gathered(id, '{RESP_DECERR, RESP_OKAY});
    env.send(g1);
    env.send(u2);
    env.send(g3);
    wait_allocated(g3);
    wait_sent(u2);
    wait_sent(g3);
    env.step(40);
    if (g1.done || u2.done || g3.done) begin
      tb_error($sformatf("ID %0d: a write completed before the held gathered write", id));
    end
    env.net.release_txn(g1, env.cycle + 1, 60);
    wait_done(g3);
    if (!(g1.b_cycle < u2.b_cycle && u2.b_cycle < g3.b_cycle)) begin
      tb_error($sformatf("ID %0d: B order of the gathered and unicast writes broken", id));
    end
  endtask

  virtual task body();
    merge_case('{RESP_OKAY, RESP_OKAY}, RESP_OKAY);
    merge_case('{RESP_OKAY, RESP_SLVERR, RESP_OKAY}, RESP_SLVERR);
    merge_case('{RESP_SLVERR, RESP_DECERR, RESP_OKAY, RESP_SLVERR}, RESP_DECERR);
    merge_case('{RESP_DECERR, RESP_SLVERR}, RESP_DECERR);
    merge_case(
        '{
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY
        },
        RESP_OKAY);
    merge_case(
        '{
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_OKAY,
            RESP_SLVERR
        },
        RESP_SLVERR);
    env.wait_idle();
    tb_info("merge cases done");
    order_case(2);
    order_case(0);
    env.wait_idle();
    tb_info("order cases done");
    env.send_random(cfg.num_txns);
  endtask
endclass
