// Conversion model, written from the adapter specification (sections Upsizer, Downsizer, B):
// for an agent burst it computes the NI bursts (parts) the converter issues, the NI W beats with
// their data, strobes and WLAST, the address of every NI beat, which NI beats make up each agent
// beat, and from the subordinate's response map the expected RRESP per agent beat and BRESP.
class tb_adapter_conv;

  static function void convert(tb_adapter_burst b, int unsigned a_bytes, int unsigned n_bytes);
    req_t            r;
    req_t            p;
    int unsigned     s;
    int unsigned     ln;
    longint unsigned nb_s;
    longint unsigned addr;
    bit              pack;
    r    = b.req;
    s    = r.size;
    nb_s = 1 << s;
    ln   = tb_adapter_axi::log2(n_bytes);
    addr = r.addr;
    b.parts.delete();
    b.ni_w.delete();
    b.ni_addr.delete();
    b.map_first = new[r.len + 1];
    b.map_count = new[r.len + 1];
    if (a_bytes == n_bytes) begin
      // Equal widths: no converter.
      b.parts.push_back(r);
      for (int unsigned i = 0; i <= r.len; i++) begin
        b.map_first[i] = i;
        b.map_count[i] = 1;
        if (b.write) b.ni_w.push_back('{data: b.wdata[i], strb: b.wstrb[i], last: (i == r.len)});
      end
    end else if (a_bytes < n_bytes) begin
      // Upsizer.
      pack = (r.burst == BURST_INCR) && r.cache[1] && !r.lock;
      if (pack) begin
        p = r;
        p.size = ln;
        p.burst = BURST_INCR;
        p.len =
            int'((tb_adapter_axi::align(addr % n_bytes, nb_s) + (r.len + 1) * nb_s - 1) / n_bytes);
        b.parts.push_back(p);
        for (int unsigned i = 0; i <= r.len; i++) begin
          b.map_first[i] = int'(b.beat_addr(i) / n_bytes - addr / n_bytes);
          b.map_count[i] = 1;
        end
        if (b.write) pack_w(b, a_bytes, n_bytes);
        if (b.write && b.ni_w.size() != p.len + 1)
          tb_adapter_log::error("conv", $sformatf(
                                "model: %0d packed beats for len_ni %0d", b.ni_w.size(), p.len));
      end else begin
        b.parts.push_back(r);
        for (int unsigned i = 0; i <= r.len; i++) begin
          b.map_first[i] = i;
          b.map_count[i] = 1;
          if (b.write) b.ni_w.push_back(up_beat(b, i, a_bytes, n_bytes));
        end
      end
    end else if (s <= ln) begin
      // Downsizer, narrow burst: unchanged, one NI beat per agent beat.
      b.parts.push_back(r);
      for (int unsigned i = 0; i <= r.len; i++) begin
        b.map_first[i] = i;
        b.map_count[i] = 1;
        if (b.write) begin
          b.ni_w.push_back(down_beat(b, i, b.beat_addr(i), a_bytes, n_bytes));
          b.ni_w[i].last = (i == r.len);
        end
      end
    end else begin
      down_wide(b, a_bytes, n_bytes);
    end
    // Address of every NI beat (a part longer than 256 beats is a model error).
    foreach (b.parts[j]) begin
      if (b.parts[j].len > 255) begin
        tb_adapter_log::error("conv", {"model: part longer than 256 beats: ", b.str()});
        b.parts[j].len = 255;
      end
      for (int unsigned k = 0; k <= b.parts[j].len; k++)
      b.ni_addr.push_back(tb_adapter_axi::beat_addr(
                          b.parts[j].addr, b.parts[j].len, b.parts[j].size, b.parts[j].burst, k));
    end
    // Expected responses.
    if (b.write) begin
      b.exp_bresp = tb_adapter_errmap::resp_of(b.parts[0].addr, r.lock);
      foreach (b.parts[j])
      b.exp_bresp =
          tb_adapter_axi::merge(b.exp_bresp, tb_adapter_errmap::resp_of(b.parts[j].addr, r.lock));
    end else begin
      b.exp_rresp = new[r.len + 1];
      for (int unsigned i = 0; i <= r.len; i++) begin
        b.exp_rresp[i] = tb_adapter_errmap::resp_of(b.ni_addr[b.map_first[i]], r.lock);
        for (int unsigned g = b.map_first[i]; g < b.map_first[i] + b.map_count[i]; g++)
        b.exp_rresp[i] =
            tb_adapter_axi::merge(b.exp_rresp[i], tb_adapter_errmap::resp_of(b.ni_addr[g], r.lock));
      end
    end
  endfunction

  // Upsizer, one agent beat on slot (a_i mod N) / A of an NI beat; other strobes zero.
  static function w_beat_t up_beat(tb_adapter_burst b, int unsigned i, int unsigned a_bytes,
                                   int unsigned n_bytes);
    w_beat_t     w;
    int unsigned slot;
    slot   = int'((b.beat_addr(i) % n_bytes) / a_bytes);
    w.data = '0;
    w.strb = '0;
    for (int unsigned l = 0; l < a_bytes; l++) begin
      w.data[(slot*a_bytes+l)*8+:8] = b.wdata[i][l*8+:8];
      w.strb[slot*a_bytes+l]        = b.wstrb[i][l];
    end
    w.last = (i == b.req.len);
    return w;
  endfunction

  // Upsizer, packed burst: consecutive agent beats in one N-byte window form one NI beat.
  static function void pack_w(tb_adapter_burst b, int unsigned a_bytes, int unsigned n_bytes);
    w_beat_t         cur;
    w_beat_t         one;
    longint unsigned win;
    longint unsigned cur_win;
    bit              have;
    have = 1'b0;
    for (int unsigned i = 0; i <= b.req.len; i++) begin
      win = b.beat_addr(i) / n_bytes;
      if (have && win != cur_win) begin
        cur.last = 1'b0;
        b.ni_w.push_back(cur);
        have = 1'b0;
      end
      one = up_beat(b, i, a_bytes, n_bytes);
      if (!have) begin
        cur     = one;
        cur_win = win;
        have    = 1'b1;
      end else begin
        for (int unsigned l = 0; l < n_bytes; l++) begin
          if (one.strb[l]) begin
            cur.data[l*8+:8] = one.data[l*8+:8];
            cur.strb[l]      = 1'b1;
          end
        end
      end
    end
    cur.last = 1'b1;
    b.ni_w.push_back(cur);
  endfunction

  // Downsizer: the NI beat of window address w taken from agent beat i (slot (w mod A) / N).
  static function w_beat_t down_beat(tb_adapter_burst b, int unsigned i, addr_t w,
                                     int unsigned a_bytes, int unsigned n_bytes);
    w_beat_t     nw;
    int unsigned slot;
    slot    = int'((w % a_bytes) / n_bytes);
    nw.data = '0;
    nw.strb = '0;
    for (int unsigned l = 0; l < n_bytes; l++) begin
      nw.data[l*8+:8] = b.wdata[i][(slot*n_bytes+l)*8+:8];
      nw.strb[l]      = b.wstrb[i][slot*n_bytes+l];
    end
    nw.last = 1'b0;
    return nw;
  endfunction

  // Downsizer, wide burst (size above the NI width): NI beats per agent beat, then parts.
  static function void down_wide(tb_adapter_burst b, int unsigned a_bytes, int unsigned n_bytes);
    req_t            r;
    req_t            p;
    longint unsigned nb_s;
    longint unsigned addr;
    longint unsigned rr;
    longint unsigned skip;
    longint unsigned nbt;
    longint unsigned a_i;
    longint unsigned w0;
    longint unsigned ce;
    longint unsigned container;
    longint unsigned base;
    int unsigned     g;
    int unsigned     idx;
    r    = b.req;
    nb_s = 1 << r.size;
    addr = r.addr;
    rr   = nb_s / n_bytes;
    skip = (addr % nb_s) / n_bytes;
    g    = 0;
    for (int unsigned i = 0; i <= r.len; i++) begin
      a_i            = b.beat_addr(i);
      w0             = tb_adapter_axi::align(a_i, n_bytes);
      ce             = tb_adapter_axi::align(a_i, nb_s) + nb_s;
      b.map_first[i] = g;
      b.map_count[i] = int'((ce - w0) / n_bytes);
      for (longint unsigned w = w0; w < ce; w += n_bytes) begin
        if (b.write) b.ni_w.push_back(down_beat(b, i, addr_t'(w), a_bytes, n_bytes));
        g++;
      end
    end
    p      = r;
    p.size = tb_adapter_axi::log2(n_bytes);
    case (r.burst)
      BURST_WRAP: begin
        nbt = (r.len + 1) * rr;
        if (nbt <= 16) begin
          p.len = int'(nbt - 1);
          b.parts.push_back(p);
        end else begin
          container = (r.len + 1) * nb_s;
          base      = tb_adapter_axi::align(addr, container);
          p.burst   = BURST_INCR;
          p.len     = int'((base + container - addr) / n_bytes - 1);
          b.parts.push_back(p);
          if (addr != base) begin
            p.addr = addr_t'(base);
            p.len  = int'((addr - base) / n_bytes - 1);
            b.parts.push_back(p);
          end
        end
      end
      BURST_FIXED: begin
        p.burst = BURST_INCR;
        p.len   = int'(rr - skip - 1);
        for (int unsigned i = 0; i <= r.len; i++) b.parts.push_back(p);
      end
      default: begin
        nbt = (r.len + 1) * rr - skip;
        for (longint unsigned j = 0; j * 256 < nbt; j++) begin
          p.addr = (j == 0) ? r.addr :
              addr_t'(tb_adapter_axi::align(addr, n_bytes) + j * 256 * n_bytes);
          p.len = int'(((nbt - j * 256) > 256) ? 255 : (nbt - j * 256 - 1));
          b.parts.push_back(p);
        end
      end
    endcase
    // WLAST on the last beat of each part; the part lengths must add up to the NI beats.
    idx = 0;
    foreach (b.parts[j]) begin
      idx += b.parts[j].len + 1;
      if (b.write && idx <= b.ni_w.size()) b.ni_w[idx-1].last = 1'b1;
    end
    if (idx != g)
      tb_adapter_log::error("conv", $sformatf(
                            "model: parts carry %0d beats, windows %0d (%s)", idx, g, b.str()));
  endfunction

endclass
