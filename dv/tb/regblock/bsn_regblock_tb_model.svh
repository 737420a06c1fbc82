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
// - IRQ_STATUS.DECERR is set when an error enters the empty log; irq = IRQ_STATUS & IRQ_ENABLE;
// - tgt_lo_cap follows TGT_LO_CAP (latest written value wins).
// The model changes state at the clock edge where the unit samples the event or the APB write;
// the values read back through the crossings lag it, so exact comparisons are made only after
// the environment has let the crossings settle.
class bsn_regblock_tb_model;
  bsn_regblock_tb_cfg            cfg;
  bsn_regblock_tb_reg_map        map;
  logic                   [31:0] rw_val[string];
  // error log, as in the noc_clk domain
  bit                            log_valid;
  decerr_event_t                 log_first;
  int unsigned                   log_count;
  bit                            log_cleared;  // cleared since reset: address and ID unknown
  longint                        events_total;
  longint                        log_set_time;  // noc edge at which the log became valid
  // interrupt status
  bit                            irq_status;
  // TGT_LO_CAP values written since reset, in order, starting with the reset value
  logic                   [ 7:0] cap_hist                                                    [$];
  longint                        cap_hist_time                                               [$];
  int unsigned                   cap_idx;  // oldest value tgt_lo_cap may still show
  longint                        cap_valid_from;
  bit                            in_reset;

  function new(bsn_regblock_tb_cfg cfg, bsn_regblock_tb_reg_map map);
    this.cfg = cfg;
    this.map = map;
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
    log_valid    = 1'b0;
    log_first    = '0;
    log_count    = 0;
    log_cleared  = 1'b0;
    log_set_time = NEVER;
    irq_status   = 1'b0;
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
      v = r.put(v, "COUNT", log_count);
    end
    return v;
  endfunction

  function bit irq_enable();
    return map.get("IRQ_ENABLE").get(rw_val["IRQ_ENABLE"], "DECERR") != 0;
  endfunction

  function bit irq_level();
    return irq_status && irq_enable();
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
      "IRQ_STATUS": exp = r.put('0, "DECERR", irq_status);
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
    case (r.access)
      ACC_RW: begin
        rw_val[r.name] = strb_merge(rw_val[r.name], wdata, strb) & r.mask();
        if (r.name == "TGT_LO_CAP") begin
          cap_hist.push_back(cap_value());
          cap_hist_time.push_back(t);
        end
      end
      ACC_W1C: begin
        if (r.name == "IRQ_STATUS" && (ones & r.field_mask("DECERR")) != 0) irq_status = 1'b0;
        if (r.name == "ERR_STATUS" && (ones & r.field_mask("VALID")) != 0) clear_log();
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
      if (!log_valid) begin
        log_valid    = 1'b1;
        log_first    = info[i];
        log_set_time = $time;
        irq_status   = 1'b1;
      end
    end
    events_total += n;
    log_count = (log_count + n > COUNT_MAX) ? COUNT_MAX : log_count + n;
  endfunction
endclass
