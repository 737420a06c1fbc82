// AXI4 address arithmetic from the AMBA AXI specification (burst address calculation), used by
// the conversion model, the subordinate model and the checkers.
class tb_adapter_axi;

  static function int unsigned log2(int unsigned v);
    int unsigned r;
    r = 0;
    while ((1 << (r + 1)) <= v) r++;
    return r;
  endfunction

  static function longint unsigned align(longint unsigned a, int unsigned bytes);
    return a & ~(longint'(bytes) - 1);
  endfunction

  // Address of beat i of a burst.
  static function addr_t beat_addr(addr_t addr, int unsigned len, int unsigned size,
                                   logic [1:0] burst, int unsigned i);
    longint unsigned a;
    longint unsigned nbytes;
    longint unsigned container;
    longint unsigned base;
    a      = addr;
    nbytes = 1 << size;
    case (burst)
      BURST_FIXED: return addr;
      BURST_WRAP: begin
        container = (len + 1) * nbytes;
        base      = a & ~(container - 1);
        return addr_t'(base + ((a - base + i * nbytes) & (container - 1)));
      end
      default: begin
        if (i == 0) return addr;
        return addr_t'(align(a, nbytes) + i * nbytes);
      end
    endcase
  endfunction

  // Byte lanes (of a bus of bus_bytes) that a beat at address x of size 2**size addresses: from
  // x to the end of its 2**size-aligned container.
  static function strb_t lane_mask(addr_t x, int unsigned size, int unsigned bus_bytes);
    strb_t           m;
    longint unsigned lo;
    longint unsigned hi;
    m  = '0;
    lo = x;
    hi = align(x, 1 << size) + (1 << size) - 1;
    for (longint unsigned b = lo; b <= hi; b++) m[b%bus_bytes] = 1'b1;
    return m;
  endfunction

  // Merge of part responses as the specification states: DECERR > SLVERR > OKAY, EXOKAY only
  // when both are EXOKAY.
  static function logic [1:0] merge(logic [1:0] a, logic [1:0] b);
    if (a == RESP_DECERR || b == RESP_DECERR) return RESP_DECERR;
    if (a == RESP_SLVERR || b == RESP_SLVERR) return RESP_SLVERR;
    if (a == RESP_EXOKAY && b == RESP_EXOKAY) return RESP_EXOKAY;
    return RESP_OKAY;
  endfunction

  static function bit resp_ok(logic [1:0] r);
    return (r == RESP_OKAY) || (r == RESP_EXOKAY);
  endfunction

  static function string req_str(req_t r);
    return $sformatf(
        "id=%0d addr=%h len=%0d size=%0d burst=%0d lock=%b cache=%h prot=%h qos=%h",
        r.id,
        r.addr,
        r.len,
        r.size,
        r.burst,
        r.lock,
        r.cache,
        r.prot,
        r.qos
    );
  endfunction

  // AXI4 legality of a request on a bus of bus_bytes.
  static function string illegal(req_t r, int unsigned bus_bytes);
    longint unsigned nbytes;
    longint unsigned first;
    longint unsigned last;
    nbytes = 1 << r.size;
    if ((1 << r.size) > bus_bytes) return "size wider than the bus";
    if (r.len > 255) return "len above 255";
    if (r.burst == 2'b11) return "reserved burst type";
    if (r.burst == BURST_WRAP) begin
      if (!(r.len inside {1, 3, 7, 15})) return "WRAP length not 2, 4, 8 or 16";
      if (align(r.addr, nbytes) != r.addr) return "WRAP address not aligned to the size";
    end
    if (r.burst == BURST_FIXED && r.len > 15) return "FIXED burst longer than 16 beats";
    if (r.burst == BURST_INCR) begin
      first = r.addr;
      last  = align(r.addr, nbytes) + (r.len + 1) * nbytes - 1;
      if ((first >> 12) != (last >> 12)) return "INCR burst crosses a 4 KB boundary";
    end
    return "";
  endfunction

endclass
