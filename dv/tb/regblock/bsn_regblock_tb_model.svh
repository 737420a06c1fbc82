// bsn_regblock_tb_model: reference model of the register block, from the register
// specification. Offsets, fields, access types and reset values come from the register map
// (bsn_regblock_tb_reg_map); the behaviour below is typed in from the specification:
// - ID.CONFIG and the CFG0 fields read the unit parameters (their reset column is zero);
// - RW registers keep the bytes that PSTRB selects, reserved bits read zero;
// - IRQ_STATUS.DECERR and ERR_STATUS.VALID are the write-1-to-clear fields, other fields of
//   those registers are read-only;
// - the error log holds the first decode error since the last clear (lowest initiator index
//   among simultaneous events) and counts every event, saturating at 65535; writing 1 to
//   ERR_STATUS.VALID clears the log and the count;
// - IRQ_STATUS.DECERR is set when an error enters the empty log, QOS_SAT / QOS_URG with a
//   regulator's QOS_STATUS.SAT / URG; irq = |(IRQ_STATUS & IRQ_ENABLE);
// - tgt_lo_cap follows TGT_LO_CAP; CONG_VALUE shows the selected cong_value input (zero outside
//   the mesh or the ports); QOS_COMMIT, QOS_STATUS and the counters follow the stand-in
//   regulators (bsn_regblock_tb_qos_sub), exact only once the crossings have settled.
// - FAULT_MAP (node bypass): a write is refused (PSLVERR, map unchanged, FAULT_STATUS.REFUSED and
//   IRQ_STATUS.FAULT set) while PENDING is 1, or when the merged map has a bit outside the mesh or
//   more than one bit; an accepted write sets PENDING, which stays 1 in this bench (its quiesce
//   state input stays RUN, so no map is applied; APPLIED reads zero);
// - MCAST_GROUP[g] (multicast): RW, bits of nodes without an invalidation port (cfg
//   inv_node_mask) read zero; MCAST_STATUS.PENDING is open after a group write until the
//   crossings have settled, then zero; IRQ_STATUS.MCAST_ERR is set by every error event of a
//   multicast kind (12 to 14), whether or not it enters the log;
// The model changes state at the edge where the unit samples the event or the APB write; values
// read back through the crossings lag it and are compared exactly only after settling.
class bsn_regblock_tb_model;
  bsn_regblock_tb_cfg cfg;
  bsn_regblock_tb_reg_map map;
  logic [31:0] rw_val[string];
  // error log, as in the noc_clk domain
  bit log_valid;
  decerr_event_t log_first;
  int unsigned log_count;
  bit log_cleared;  // cleared since reset: address and ID unknown
  longint events_total;
  longint log_set_time;  // noc edge at which the log became valid
  // interrupt status: DECERR, QOS_SAT, QOS_URG
  logic [2:0] irq_status;
  // node bypass: FAULT_STATUS.PENDING and REFUSED, IRQ_STATUS.FAULT
  bit fault_pending;
  bit fault_refused;
  bit fault_irq;
  // multicast: IRQ_STATUS.MCAST_ERR, and no group write since the crossings settled
  bit mcast_irq;
  bit mcast_quiet;
  // regulator blocks: QOS_STATUS (SAT bit 0, URG bit 1) and the stand-in regulators
  logic [1:0] qos_status[MAX_INI];
  bsn_regblock_tb_qos_sub qos_sub[MAX_INI];
  int unsigned commits_written[MAX_INI];
  int unsigned clears_written[MAX_INI];
  // congestion inputs as driven (noc_clk), node by port
  logic [7:0] cong_in[64][8];
  // crossings settled: no CONG_SEL or QOS_COMMIT write and no input or snapshot change since
  bit sel_quiet;
  bit snap_quiet;
  // TGT_LO_CAP values written since reset, in order, starting with the reset value
  logic [7:0] cap_hist[$];
  longint cap_hist_time[$];
  int unsigned cap_idx;  // oldest value tgt_lo_cap may still show
  longint cap_valid_from;
  bit in_reset;

  function new(bsn_regblock_tb_cfg cfg, bsn_regblock_tb_reg_map map);
    this.cfg = cfg;
    this.map = map;
    // The top drives every congestion input to zero at time zero.
    foreach (cong_in[n, p]) cong_in[n][p] = '0;
    reset_assert();
  endfunction

  function void reset_assert();
    in_reset       = 1'b1;
    cap_valid_from = NEVER;
  endfunction

  // Reset released at time t: every register holds its reset value.
  function void reset_release(longint t);
    in_reset = 1'b0;
    rw_val.delete();
    foreach (map.regs[i]) begin
      if (map.regs[i].access == ACC_RW) rw_val[map.regs[i].name] = map.regs[i].reset_value();
    end
    log_valid     = 1'b0;
    log_first     = '0;
    log_count     = 0;
    log_cleared   = 1'b0;
    log_set_time  = NEVER;
    irq_status    = '0;
    fault_pending = 1'b0;
    fault_refused = 1'b0;
    fault_irq     = 1'b0;
    mcast_irq     = 1'b0;
    mcast_quiet   = 1'b1;
    foreach (qos_status[i]) begin
      qos_status[i]      = '0;
      commits_written[i] = 0;
      clears_written[i]  = 0;
    end
    sel_quiet  = 1'b1;
    snap_quiet = 1'b1;
    cap_hist.delete();
    cap_hist_time.delete();
    cap_hist.push_back(cap_value());
    cap_hist_time.push_back(t);
    cap_idx        = 0;
    cap_valid_from = t + cfg.bound_ps(cfg.cap_lat_apb, cfg.cap_lat_noc);
  endfunction

  // Fields that read the unit parameters.
  function logic [31:0] static_value(bsn_regblock_tb_reg r);
    logic [31:0] v;
    v = r.reset_value();
    case (r.name)
      "ID": v = r.put(v, "CONFIG", cfg.config_id);
      "CFG0": begin
        v = r.put(v, "MESH_X", cfg.mesh_x);
        v = r.put(v, "MESH_Y", cfg.mesh_y);
        v = r.put(v, "FLIT_BYTES", cfg.flit_w / 8);
        v = r.put(v, "NUM_INI", cfg.num_ini);
        v = r.put(v, "NUM_TGT", cfg.num_tgt);
      end
      default: ;
    endcase
    return v;
  endfunction

  function logic [31:0] err_status_value();
    bsn_regblock_tb_reg        r;
    logic               [31:0] v;
    r = map.get("ERR_STATUS");
    v = '0;
    if (log_valid) begin
      v = r.put(v, "VALID", 1);
      v = r.put(v, "IS_WRITE", log_first.is_write);
      v = r.put(v, "INI", log_first.ini);
      v = r.put(v, "KIND", log_first.kind);
      v = r.put(v, "COUNT", log_count);
    end
    return v;
  endfunction

  function logic [2:0] irq_enable();
    bsn_regblock_tb_reg r;
    r = map.get("IRQ_ENABLE");
    return {
      r.get(rw_val["IRQ_ENABLE"], "QOS_URG") != 0,
      r.get(rw_val["IRQ_ENABLE"], "QOS_SAT") != 0,
      r.get(rw_val["IRQ_ENABLE"], "DECERR") != 0
    };
  endfunction

  function bit fault_irq_en();
    return map.get("IRQ_ENABLE").get(rw_val["IRQ_ENABLE"], "FAULT") != 0;
  endfunction

  function bit mcast_irq_en();
    return map.get("IRQ_ENABLE").get(rw_val["IRQ_ENABLE"], "MCAST_ERR") != 0;
  endfunction

  function bit irq_level();
    return ((irq_status & irq_enable()) != 0) || (fault_irq && fault_irq_en()) ||
        (mcast_irq && mcast_irq_en());
  endfunction

  // A write of wdata with strb to addr is a refused FAULT_MAP write (before the write).
  function bit fault_refuse(logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb);
    bsn_regblock_tb_reg        r;
    logic               [15:0] v;
    logic               [15:0] node_mask;
    r = map.at(addr);
    if (r == null || r.name != "FAULT_MAP") return 1'b0;
    v         = 16'(strb_merge(rw_val["FAULT_MAP"], wdata, strb));
    node_mask = 16'((64'd1 << (cfg.mesh_x * cfg.mesh_y)) - 64'd1);
    return fault_pending || ((v & ~node_mask) != '0) || !$onehot0(v);
  endfunction

  // Block index and register name of an array register NAME[i]; -1 for other registers.
  static function int blk_of(string name, output string base);
    base = name;
    for (int k = 0; k < name.len(); k++) begin
      if (name.getc(k) == "[") begin
        base = name.substr(0, k - 1);
        return name.substr(k + 1, name.len() - 2).atoi();
      end
    end
    return -1;
  endfunction

  // A stand-in regulator changed its snapshot: QOS_STATUS and IRQ_STATUS events.
  function void qos_snap_change(int unsigned i, qos_snap_t old_s, qos_snap_t new_s);
    snap_quiet = 1'b0;
    sel_quiet  = 1'b0;
    if ((new_s.sat & ~old_s.sat) != 0) begin
      qos_status[i][0] = 1'b1;
      irq_status[1]    = 1'b1;
    end
    if (new_s.urg_events != old_s.urg_events) begin
      qos_status[i][1] = 1'b1;
      irq_status[2]    = 1'b1;
    end
  endfunction

  function void set_cong(int unsigned node, int unsigned port, logic [7:0] v);
    cong_in[node][port] = v;
    sel_quiet           = 1'b0;
  endfunction

  // After the environment let every crossing settle.
  function void settled();
    sel_quiet   = 1'b1;
    snap_quiet  = 1'b1;
    mcast_quiet = 1'b1;
  endfunction

  function logic [31:0] qos_read(bsn_regblock_tb_reg r, int i, string base, output bit known);
    qos_snap_t s;
    known = 1'b1;
    s     = qos_sub[i].snap;
    case (base)
      "QOS_COMMIT": begin
        known = sel_quiet;
        return r.put('0, "EPOCH", s.commit_epoch);
      end
      "QOS_STATUS": begin
        known = snap_quiet;
        return r.put(r.put('0, "SAT", qos_status[i][0]), "URG", qos_status[i][1]);
      end
      "QOS_RD_BYTES": begin
        known = sel_quiet;
        return s.cnt.rd_bytes;
      end
      "QOS_WR_BYTES": begin
        known = sel_quiet;
        return s.cnt.wr_bytes;
      end
      "QOS_RD_STALL": begin
        known = sel_quiet;
        return s.cnt.rd_stall;
      end
      "QOS_WR_STALL": begin
        known = sel_quiet;
        return s.cnt.wr_stall;
      end
      default: return rw_val[r.name];
    endcase
  endfunction

  function logic [31:0] cong_read(bsn_regblock_tb_reg r);
    bsn_regblock_tb_reg        s;
    int unsigned               node;
    int unsigned               port;
    logic               [31:0] v;
    s    = map.get("CONG_SEL");
    node = s.get(rw_val["CONG_SEL"], "NODE");
    port = s.get(rw_val["CONG_SEL"], "PORT");
    v    = r.put(r.put('0, "SEL_NODE", node), "SEL_PORT", port);
    if (node < cfg.mesh_x * cfg.mesh_y && port < NUM_PORTS)
      v = r.put(v, "VALUE", cong_in[node][port]);
    return v;
  endfunction

  function logic [7:0] cap_value();
    return 8'(map.get("TGT_LO_CAP").get(rw_val["TGT_LO_CAP"], "CAP"));
  endfunction

  // Expected read value of addr; returns 0 where the specification leaves the value open (the
  // logged address and ID after a clear, before the next error).
  function bit expect_read(logic [11:0] addr, output logic [31:0] exp);
    bsn_regblock_tb_reg r;
    exp = '0;
    r   = map.at(addr);
    if (r == null) return 1'b0;
    case (r.name)
      "IRQ_STATUS": begin
        if (!snap_quiet) return 1'b0;
        exp = r.put(
            r.put(
                r.put('0, "DECERR", irq_status[0]), "QOS_SAT", irq_status[1]
            ),
            "QOS_URG",
            irq_status[2]
        );
        exp = r.put(exp, "FAULT", fault_irq);
        exp = r.put(exp, "MCAST_ERR", mcast_irq);
      end
      "MCAST_STATUS": begin
        if (!mcast_quiet) return 1'b0;
        exp = r.put('0, "PENDING", 0);
      end
      "FAULT_STATUS": begin
        exp = r.put(r.put('0, "PENDING", fault_pending), "REFUSED", fault_refused);
      end
      "CONG_VALUE": begin
        if (!sel_quiet) return 1'b0;
        exp = cong_read(r);
      end
      "PM_CNT_SEL": begin
        // SNAP_NODE (read only) names the router of the latest gated-cycle snapshot, taken on
        // noc_clk with the selection: NODE once the crossing has settled, open before.
        if (!sel_quiet) return 1'b0;
        exp = r.put(rw_val[r.name], "SNAP_NODE", r.get(rw_val[r.name], "NODE"));
      end
      "ERR_STATUS": exp = err_status_value();
      "ERR_ADDR_LO", "ERR_ADDR_HI", "ERR_ID": begin
        if (log_valid) begin
          if (r.name == "ERR_ADDR_LO") exp = r.put('0, "ADDR", log_first.addr[31:0]);
          else if (r.name == "ERR_ADDR_HI") exp = r.put('0, "ADDR", log_first.addr[39:32]);
          else exp = r.put('0, "ID", log_first.id);
        end else if (log_cleared) return 1'b0;
        else exp = r.reset_value();
      end
      default: begin
        string base;
        int    i;
        bit    known;
        i = blk_of(r.name, base);
        // Regulator blocks follow their stand-in regulators; other arrays are plain registers.
        if (i >= 0 && base.substr(0, 3) == "QOS_") begin
          exp = qos_read(r, i, base, known);
          return known;
        end
        if (r.access == ACC_RW) exp = rw_val[r.name];
        else exp = static_value(r);
      end
    endcase
    return 1'b1;
  endfunction

  // A write of a mapped register, at the APB edge that completes it.
  function void apb_write(logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb, longint t);
    bsn_regblock_tb_reg        r;
    logic               [31:0] ones;
    r = map.at(addr);
    if (r == null) return;
    ones = wdata & strb_mask(strb);
    if (r.name == "FAULT_MAP") begin
      if (fault_refuse(addr, wdata, strb)) begin
        fault_refused = 1'b1;
        fault_irq     = 1'b1;
        return;
      end
      fault_pending = 1'b1;
    end
    case (r.access)
      ACC_RW: begin
        string base;
        int    i;
        rw_val[r.name] = strb_merge(rw_val[r.name], wdata, strb) & r.rw_mask();
        i              = blk_of(r.name, base);
        if (i >= 0 && base == "MCAST_GROUP") begin
          rw_val[r.name] &= 32'(cfg.inv_node_mask);
          mcast_quiet = 1'b0;
        end
        if (r.name == "CONG_SEL" || r.name == "PM_CNT_SEL") sel_quiet = 1'b0;
        if (i >= 0 && base == "QOS_COMMIT") begin
          if ((ones & r.field_mask("COMMIT")) != 0) begin
            commits_written[i]++;
            sel_quiet = 1'b0;
          end
          if ((ones & r.field_mask("CLEAR")) != 0) begin
            // The counters and SAT read zero at once.
            clears_written[i]++;
            qos_status[i][0] = 1'b0;
            sel_quiet        = 1'b0;
          end
        end
        if (r.name == "TGT_LO_CAP") begin
          cap_hist.push_back(cap_value());
          cap_hist_time.push_back(t);
        end
      end
      ACC_W1C: begin
        if (r.name == "IRQ_STATUS") begin
          if ((ones & r.field_mask("DECERR")) != 0) irq_status[0] = 1'b0;
          if ((ones & r.field_mask("QOS_SAT")) != 0) irq_status[1] = 1'b0;
          if ((ones & r.field_mask("QOS_URG")) != 0) irq_status[2] = 1'b0;
          if ((ones & r.field_mask("FAULT")) != 0) fault_irq = 1'b0;
          if ((ones & r.field_mask("MCAST_ERR")) != 0) mcast_irq = 1'b0;
        end
        begin
          string base;
          int    i;
          i = blk_of(r.name, base);
          if (i >= 0 && base == "QOS_STATUS") begin
            if ((ones & r.field_mask("SAT")) != 0) qos_status[i][0] = 1'b0;
            if ((ones & r.field_mask("URG")) != 0) qos_status[i][1] = 1'b0;
          end
        end
        if (r.name == "ERR_STATUS" && (ones & r.field_mask("VALID")) != 0) clear_log();
        if (r.name == "FAULT_STATUS" && (ones & r.field_mask("REFUSED")) != 0) fault_refused = 1'b0;
      end
      default: ;
    endcase
  endfunction

  function void clear_log();
    log_valid    = 1'b0;
    log_count    = 0;
    log_cleared  = 1'b1;
    log_set_time = NEVER;
  endfunction

  // The events of one noc_clk cycle, at the edge where the unit samples them.
  function void noc_events(ini_vec_t vec, const ref ev_info_t info);
    int unsigned n;
    n = 0;
    for (int i = 0; i < cfg.num_ini; i++) begin
      if (!vec[i]) continue;
      n++;
      if (info[i].kind inside {ERR_KIND_MCAST_RD, ERR_KIND_MCAST_FMT, ERR_KIND_MCAST_EMPTY}) begin
        mcast_irq  = 1'b1;
        snap_quiet = 1'b0;
      end
      if (!log_valid) begin
        log_valid     = 1'b1;
        log_first     = info[i];
        log_set_time  = $time;
        irq_status[0] = 1'b1;
      end
    end
    events_total += n;
    log_count = (log_count + n > COUNT_MAX) ? COUNT_MAX : log_count + n;
  endfunction
endclass
