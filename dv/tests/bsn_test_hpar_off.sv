// hpar_off: header checks disabled (error-protection specification, header protection: with
// RAS_CTRL.HPAR_EN 0 no header error is logged and the routers and NIs act as for a good
// header; error injection). With RAS_CTRL = DPAR_EN only (HPAR_EN 0, TO_EN 0, read back), the
// injection register flips one header parity bit, once, before one directed transaction (ID 2)
// from each initiator to a random target, a read and then a write, in four cases: hpar and
// tpar of the request header (armed at the initiator NI; the first read of initiator 0 is a
// one-beat read of the bus width), and hpar and tpar of the response header (armed at the
// target NI). In every case DONE is set, the request reaches the subordinate and the
// transaction completes OKAY with the model's data (a write's bytes land), RAS_LOG stays clear
// (VALID 0), every per-kind counter reads zero and no error-protection IRQ_STATUS bit is set.
// RAS_CTRL gets its reset value back at the end.
class bsn_test_hpar_off extends bsn_test_ras_base;
  // Cases: the header and parity bit flipped.
  localparam int unsigned REQ_HPAR = 0;
  localparam int unsigned REQ_TPAR = 1;
  localparam int unsigned RSP_HPAR = 2;
  localparam int unsigned RSP_TPAR = 3;
  // AXI ID of every directed transaction.
  localparam bit [7:0] TXN_ID = 8'd2;

  function new(bsn_top_env env);
    super.new("hpar_off", env, 1);
  endfunction

  virtual function void configure();
    env.use_poison(0);
  endfunction

  function string case_name(int unsigned mode, bit is_write);
    string d = is_write ? "write" : "read";
    case (mode)
      REQ_HPAR: return {"request hpar flipped on a ", d};
      REQ_TPAR: return {"request tpar flipped on a ", d};
      RSP_HPAR: return {"response hpar flipped on a ", d};
      default:  return {"response tpar flipped on a ", d};
    endcase
  endfunction

  // The reset value of RAS_CTRL (register package).
  function bit [31:0] ctrl_reset();
    return (32'(bsn_regs_pkg::RAS_CTRL_DPAR_EN_RESET) << bsn_regs_pkg::RAS_CTRL_DPAR_EN_LSB) |
        (32'(bsn_regs_pkg::RAS_CTRL_HPAR_EN_RESET) << bsn_regs_pkg::RAS_CTRL_HPAR_EN_LSB) |
        (32'(bsn_regs_pkg::RAS_CTRL_TO_EN_RESET) << bsn_regs_pkg::RAS_CTRL_TO_EN_LSB);
  endfunction

  // RAS_CTRL = v, read back after the settings bundle has crossed.
  task set_ctrl(bit [31:0] v);
    bit [31:0] d;
    wr(bsn_regs_pkg::REG_RAS_CTRL, v);
    noc_cycles(SETTLE);
    rd(bsn_regs_pkg::REG_RAS_CTRL, d);
    if (d != v) bsn_tb_log::error(name, $sformatf("RAS_CTRL reads %08h, written %08h", d, v));
  endtask

  // Log clear, every counter zero and no error-protection status bit, after the snapshot of
  // the last event has had time to reach the registers.
  task check_clean(string what);
    bit          [31:0] d;
    int unsigned        zero[NUM_KINDS] = '{default: 0};
    noc_cycles(100);
    rd(bsn_regs_pkg::REG_RAS_LOG, d);
    if (d[bsn_regs_pkg::RAS_LOG_VALID_LSB])
      bsn_tb_log::error(name, $sformatf("%s: RAS_LOG %08h valid with header checks off", what, d));
    check_counts(what, zero);
    check_irq(what, 32'h0);
  endtask

  task one_case(int unsigned ini, int unsigned tgt, bit is_write, int unsigned mode);
    bsn_top_traffic_seq s;
    bsn_axi_txn t;
    bit ok;
    longint cyc;
    int unsigned ini_node = cfg.ini_nodes[ini];
    int unsigned tgt_node = cfg.tgt_nodes[tgt];
    int unsigned n_tgt = is_write ? env.model.n_tgt_wr : env.model.n_tgt_rd;
    int unsigned bb = cfg.ini_bus_bytes(ini);
    bit at_sub = (mode == RSP_HPAR || mode == RSP_TPAR);
    bit [7:0] len = 8'($urandom_range(3));
    tb_addr_t a = env.model.own_page(ini, tgt) + tb_addr_t'($urandom_range(31) * 64);
    string what = $sformatf("%s, initiator %0d, target %0d", case_name(mode, is_write), ini, tgt);
    ras_clear();
    if (mode == REQ_HPAR && !is_write && ini == 0) len = 8'd0;
    s = env.traffic(ini, 0);
    s.tgts = '{int'(tgt)};
    t = s.directed(is_write ? AXI_WR : AXI_RD, a, len, 3'(bsn_axi_txn::clog2_bytes(bb)), 1'b0,
                   TXN_ID);
    s.place(t, ok, 1'b1);
    if (!ok) begin
      bsn_tb_log::error(name, $sformatf("%s: could not admit %s", what, t.sprint()));
      return;
    end
    inj_arm(at_sub ? tgt_node : ini_node,
            (mode == REQ_TPAR || mode == RSP_TPAR) ? INJ_TPAR : INJ_HPAR, 0);
    send_wait(s, t, cyc);
    env.wait_idle(400000, 20);
    inj_check_done(what);
    if (t.t_done == 0) begin
      bsn_tb_log::error(name, $sformatf("%s: %s never completed", what, t.sprint()));
    end else begin
      bit resp_ok = is_write ? (t.bresp == RESP_OKAY_C) : (t.rresp.size() == int'(len) + 1);
      foreach (t.rresp[k]) if (!is_write && t.rresp[k] != RESP_OKAY_C) resp_ok = 1'b0;
      if (!resp_ok) bsn_tb_log::error(name, $sformatf("%s: %s not OKAY", what, t.sprint()));
      else bsn_tb_log::info(name, $sformatf("%s: OKAY after %0d cycles", what, cyc));
    end
    if ((is_write ? env.model.n_tgt_wr : env.model.n_tgt_rd) == n_tgt)
      bsn_tb_log::error(name, $sformatf("%s: the request never reached the subordinate", what));
    check_clean(what);
  endtask

  virtual task body();
    set_ctrl(32'(1) << bsn_regs_pkg::RAS_CTRL_DPAR_EN_LSB);
    for (int unsigned mode = REQ_HPAR; mode <= RSP_TPAR; mode++)
      for (int unsigned i = 0; i < cfg.num_ini; i++) begin
        int unsigned tgt;
        if (!ini_selected(i)) continue;
        tgt = (i == 0) ? 0 : $urandom_range(cfg.num_tgt - 1);
        one_case(i, tgt, 1'b0, mode);
        one_case(i, tgt, 1'b1, mode);
      end
    set_ctrl(ctrl_reset());
  endtask
endclass
