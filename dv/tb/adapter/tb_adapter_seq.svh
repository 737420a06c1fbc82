// Constrained-random agent bursts within the AXI4 rules: burst type by weight; size up to the
// agent width (narrow by knob); INCR length 1..256 beats and never across 4 KB; WRAP 2, 4, 8 or
// 16 beats at a size-aligned address; FIXED up to 16 beats; unaligned INCR and FIXED addresses;
// exclusive accesses (power-of-two total up to 128 bytes, aligned, up to 16 beats); AxCACHE[1]
// set or clear; strobes on the addressed lanes only, all or a random subset. Fields are drawn
// with $urandom per transaction (randomize() runs an external solver at about 100 calls per
// second, too slow for thousands of bursts); the draw order applies the constraints directly.
class tb_adapter_seq;
  tb_adapter_cfg cfg;
  int unsigned   serial;

  function new(tb_adapter_cfg cfg);
    this.cfg    = cfg;
    this.serial = 0;
  endfunction

  // dir: -1 draws the direction by write_pct, 0 forces a read, 1 a write.
  function tb_adapter_burst next(int dir = -1);
    tb_adapter_burst b;
    int unsigned     la;
    int unsigned     w;
    int unsigned     total;
    longint unsigned nbytes;
    longint unsigned page;
    longint unsigned ofs;
    longint unsigned span;
    int unsigned     region;
    strb_t           m;

    b        = new();
    b.serial = serial++;
    la       = tb_adapter_axi::log2(cfg.agent_bytes);
    b.write  = (dir < 0) ? ($urandom_range(99) < cfg.write_pct) : (dir == 1);
    b.req.id = ID_W'($urandom_range(cfg.n_ids - 1));
    // Burst type.
    w        = $urandom_range(cfg.incr_weight + cfg.wrap_weight + cfg.fixed_weight - 1);
    if (w < cfg.incr_weight) b.req.burst = BURST_INCR;
    else if (w < cfg.incr_weight + cfg.wrap_weight) b.req.burst = BURST_WRAP;
    else b.req.burst = BURST_FIXED;
    // Size.
    if (cfg.full_size_only != 0 || la == 0) b.req.size = la;
    else if ($urandom_range(99) < cfg.narrow_pct) b.req.size = $urandom_range(la - 1);
    else b.req.size = la;
    if (cfg.max_size >= 0 && b.req.size > cfg.max_size) b.req.size = cfg.max_size;
    nbytes         = 1 << b.req.size;
    b.req.lock     = ($urandom_range(99) < cfg.lock_pct);
    b.req.cache    = 4'($urandom);
    b.req.cache[1] = ($urandom_range(99) < cfg.modifiable_pct);
    b.req.prot     = 3'($urandom);
    b.req.qos      = 4'($urandom);
    // Length.
    if (b.req.lock) begin
      // Exclusive: total bytes a power of two up to 128, at most 16 beats, aligned address.
      b.req.burst = BURST_INCR;
      do begin
        b.req.len = (1 << $urandom_range(4)) - 1;
        total     = (b.req.len + 1) * nbytes;
      end while (total > 128);
    end else if (b.req.burst == BURST_WRAP) begin
      b.req.len = (1 << $urandom_range(1, 4)) - 1;
    end else if (b.req.burst == BURST_FIXED) begin
      b.req.len = $urandom_range(15);
    end else if (cfg.fixed_len >= 0) begin
      b.req.len = cfg.fixed_len;
    end else if ($urandom_range(99) < cfg.max256_pct) begin
      b.req.len = 255;
    end else if ($urandom_range(99) < cfg.long_pct) begin
      b.req.len = $urandom_range(127, 255);
    end else begin
      b.req.len = $urandom_range(cfg.max_short_len);
    end
    // INCR within 4 KB: shorten when the size makes 256 beats exceed a page.
    if (b.req.burst == BURST_INCR && (b.req.len + 1) * nbytes > 4096)
      b.req.len = int'(4096 / nbytes) - 1;
    // Address: region, page, offset that keeps the burst in its page.
    region = cfg.regions[$urandom_range(cfg.regions.size()-1)];
    page   = $urandom_range(255);
    case (b.req.burst)
      BURST_INCR: begin
        span = (b.req.len + 1) * nbytes;
        ofs  = tb_adapter_axi::align($urandom_range(int'(4096 - span)), nbytes);
        if (b.req.lock) ofs = tb_adapter_axi::align(ofs, (b.req.len + 1) * nbytes);
        else if ($urandom_range(99) < cfg.unaligned_pct) ofs += $urandom_range(nbytes - 1);
      end
      BURST_WRAP: ofs = tb_adapter_axi::align($urandom_range(4095), nbytes);
      default: begin
        ofs = $urandom_range(4095);
        if ($urandom_range(99) >= cfg.unaligned_pct) ofs = tb_adapter_axi::align(ofs, nbytes);
      end
    endcase
    b.req.addr = addr_t'((longint'(region) << tb_adapter_errmap::RegionShift) + page * 4096 + ofs);
    b.set_range();
    // W beats: data random on every lane, strobes only on the lanes the beat addresses.
    if (b.write) begin
      b.wdata = new[b.req.len + 1];
      b.wstrb = new[b.req.len + 1];
      for (int unsigned i = 0; i <= b.req.len; i++) begin
        for (int unsigned k = 0; k < MAX_BYTES / 4; k++) b.wdata[i][k*32+:32] = $urandom;
        m = tb_adapter_axi::lane_mask(b.beat_addr(i), b.req.size, cfg.agent_bytes);
        if ($urandom_range(99) < cfg.full_strb_pct) b.wstrb[i] = m;
        else b.wstrb[i] = m & strb_t'({$urandom, $urandom, $urandom, $urandom});
      end
    end
    return b;
  endfunction
endclass
