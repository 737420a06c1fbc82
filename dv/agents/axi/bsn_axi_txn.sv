// bsn_axi_txn: one AXI4 transaction, read or write, with its data, its responses and the
// expectations that the reference model attaches to it.
// Randomization: one randomize() per transaction. The solver draws only the length and the size
// inside ranges (plain range constraints keep the solver fast); pre_randomize() picks the ID,
// the burst kind, exclusive access, the range buckets and the power-of-two lengths of WRAP and
// exclusive bursts from the knobs with $urandom, and post_randomize() places the start inside a
// 4 KB page (never crossing it) and fills data and strobes. The sequence adds the page base.
// Address rules follow the AMBA AXI4 specification, section "Transfer address": beat addresses,
// byte lanes of narrow and unaligned transfers, WRAP boundaries.
class bsn_axi_txn;
  // ---- Knobs (set by the sequence before randomize) -------------------------------------------
  int unsigned       bus_bytes        = 16;  // data width of the port in bytes: 4, 8 or 16
  int unsigned       id_lo            = 0;
  int unsigned       id_hi            = 15;
  int unsigned       incr_pct         = 60;  // burst kinds: INCR, WRAP, rest FIXED
  int unsigned       wrap_pct         = 20;
  int unsigned       excl_pct         = 0;  // exclusive accesses
  int unsigned       narrow_pct       = 30;  // a size below the bus width
  int unsigned       long_pct         = 25;  // INCR of more than 16 beats
  int unsigned       single_pct       = 15;  // single-beat transfers
  int unsigned       unaligned_pct    = 30;  // INCR / FIXED start not aligned to the size
  int unsigned       partial_strb_pct = 20;  // write beats with random strobes
  int unsigned       max_len          = 255;  // INCR length limit (len field)
  int unsigned       wpois_pct        = 0;  // write beat granules with WPOISON set
  bit          [3:0] qos_lo           = 4'd0;
  bit          [3:0] qos_hi           = 4'd15;

  // ---- Solver fields and their ranges (ranges chosen in pre_randomize) ------------------------
  rand bit     [7:0] len;
  rand bit     [2:0] size;
  int unsigned       len_lo;
  int unsigned       len_hi;
  int unsigned       size_lo;
  int unsigned       size_hi;

  constraint c_len {
    len >= len_lo;
    len <= len_hi;
  }
  constraint c_size {
    size >= size_lo;
    size <= size_hi;
  }

  // ---- Transaction fields ----------------------------------------------------------------------
  tb_id_t id;
  axi_dir_e dir;
  bit [1:0] burst;
  bit lock;
  bit [3:0] cache;
  bit [2:0] prot;
  bit [3:0] qos;
  bit [5:0] atop;  // AXI5 AWATOP of an atomic write, zero otherwise
  tb_addr_t addr;
  bit [11:0] page_ofs;  // start inside its 4 KB page (post_randomize)
  tb_data_t data[];  // write data per beat, lanes as on the bus
  tb_strb_t strb[];
  // AXI5 WPOISON per beat, bit g for granule g (a 32-bit or 64-bit port: bit 0); only a granule
  // with a strobed byte is poisoned, so every poisoned granule carries data to the subordinate.
  bit [1:0] wpois[];

  // ---- Observed responses ----------------------------------------------------------------------
  tb_data_t rdata[];
  bit [1:0] rresp[];
  bit [1:0] bresp;
  bit [1:0] rpois[];  // RPOISON per R beat
  int unsigned beat_idx;  // next beat to drive, receive or check

  // ---- Bookkeeping and expectations (reference model) -----------------------------------------
  static int unsigned next_uid = 0;
  int unsigned uid;
  int ini = -1;  // initiator index
  int tgt = -1;  // target index, -1 unmapped (decode error)
  bit [1:0] exp_resp;  // expected RRESP of every beat, or BRESP
  bit updates_mem;  // a write whose bytes must land in memory
  bit tgt_skip;  // a write that must not reach the subordinate (a failed exclusive at a target
                 // NI monitor)
  bit excl_mon_tgt;  // decoded to a target whose target NI answers exclusives itself
  bit exp_either;  // an exclusive write whose outcome the model cannot know: OKAY or EXOKAY
  // The response may be OKAY instead of exp_resp (a response timeout that may or may not expire
  // first); an OKAY read beat carries the model's data.
  bit exp_or_okay;
  // Strobed bytes per address in beat order (a FIXED burst writes an address once per beat):
  // exp_val[{k, address}] is the k-th; exp_cnt counts them, exp_head is the next to arrive.
  bit [7:0] exp_val[bit [44:0]];
  bit exp_pois[bit [44:0]];  // the k-th strobed byte of an address came from a poisoned granule
  int unsigned exp_cnt[tb_addr_t];
  int unsigned exp_head[tb_addr_t];
  bit [7:0] fin_bytes[tb_addr_t];  // last strobed byte per address (an atomic: its result)
  bit [7:0] amo_old[tb_addr_t];  // an atomic: the original bytes it returns
  int unsigned rsp_left;  // an atomic: responses (R, B) still to come
  bit amo_unit_tgt;  // an atomic decoded to a target NI that executes it
  bit tgt_write_opt;  // the target may leave out the write (failed AtomicCompare in a unit)
  longint due;  // subordinate: cycle from which the response may go
  longint t_gen;  // times in ps: generated, address handshake, first data, done
  longint t_addr;
  longint t_first;
  longint t_done;
  // An injected data parity error on this transaction's first NI beat (error-injection test):
  // a write expects WPOISON on granule inj_gran of its first beat at the target; a read expects
  // RPOISON on the bytes inj_lo..inj_hi (the injected granule of the first target beat).
  int inj_gran = -1;
  tb_addr_t inj_lo = 1;
  tb_addr_t inj_hi = 0;

  function new();
    uid = next_uid++;
  endfunction

  // ---- Randomization ---------------------------------------------------------------------------
  function void pre_randomize();
    int unsigned       max_size = clog2_bytes(bus_bytes);
    int unsigned       r = $urandom_range(99);
    bit          [7:0] excl_lens                         [5] = '{8'd0, 8'd1, 8'd3, 8'd7, 8'd15};
    id   = tb_id_t'($urandom_range(id_hi, id_lo));
    lock = ($urandom_range(99) < excl_pct);
    if (r < incr_pct) burst = BURST_INCR_C;
    else if (r < incr_pct + wrap_pct) burst = BURST_WRAP_C;
    else burst = BURST_FIXED_C;
    size_hi = max_size;
    size_lo = ($urandom_range(99) < narrow_pct || max_size == 0) ? 0 : max_size;
    if (lock) begin
      // Exclusive: at most 16 beats and 128 bytes, a power of two, aligned to its total size.
      if (burst == BURST_FIXED_C) burst = BURST_INCR_C;
      len_lo = excl_lens[$urandom_range(4, (burst==BURST_WRAP_C)?1 : 0)];
      len_hi = len_lo;
      while (((len_lo + 1) << size_hi) > 128) size_hi--;
      if (size_lo > size_hi) size_lo = size_hi;
    end else if (burst == BURST_WRAP_C) begin
      // WRAP: 2, 4, 8 or 16 beats.
      len_lo = excl_lens[$urandom_range(4, 1)];
      len_hi = len_lo;
    end else begin
      r = $urandom_range(99);
      if (r < single_pct) begin
        len_lo = 0;
        len_hi = 0;
      end else if (burst == BURST_INCR_C && r < single_pct + long_pct && max_len >= 16) begin
        len_lo = 16;
        len_hi = max_len;
        if ($urandom_range(9) == 0) len_lo = max_len;  // the longest burst, now and then
      end else begin
        len_lo = 1;
        len_hi = (burst == BURST_INCR_C && max_len < 15) ? max_len : 15;
        if (len_hi < len_lo) len_lo = len_hi;
      end
    end
  endfunction

  function void post_randomize();
    int unsigned nb = 1 << size;
    int unsigned tot = (int'(len) + 1) * nb;
    int unsigned astart;
    if (lock || burst == BURST_WRAP_C) begin
      // WRAP: aligned to the size; exclusive: aligned to the total size.
      astart   = lock ? $urandom_range(4096 / tot - 1) * tot : $urandom_range(4096 / nb - 1) * nb;
      page_ofs = 12'(astart);
    end else begin
      astart = (burst == BURST_INCR_C) ? $urandom_range((4096 - tot) / nb) * nb :
          $urandom_range(4096 / nb - 1) * nb;
      if (nb > 1 && $urandom_range(99) < unaligned_pct) astart += $urandom_range(nb - 1);
      page_ofs = 12'(astart);
    end
    case ($urandom_range(
        4
    ))
      0: cache = 4'b0000;
      1: cache = 4'b0010;
      2: cache = 4'b0011;
      3: cache = 4'b1111;
      default: cache = 4'b0011;
    endcase
    prot = 3'($urandom_range(7));
    qos  = 4'($urandom_range(qos_hi, qos_lo));
    addr = tb_addr_t'(page_ofs);
    if (dir == AXI_WR) fill_write_data();
  endfunction

  // Data and strobes of every beat: strobes only on the active byte lanes of the beat, all of
  // them or a random subset.
  function void fill_write_data();
    bit partial = ($urandom_range(99) < partial_strb_pct);
    data  = new[int'(len) + 1];
    strb  = new[int'(len) + 1];
    wpois = new[int'(len) + 1];
    for (int unsigned n = 0; n <= len; n++) begin
      for (int w = 0; w < TB_DATA_W / 32; w++) data[n][w*32+:32] = $urandom();
      strb[n] = lane_mask(addr, len, size, burst, n, bus_bytes);
      if (partial) strb[n] &= tb_strb_t'({$urandom(), $urandom()});
    end
    fill_poison();
  endfunction

  // WPOISON of every beat: each granule with a strobed byte is poisoned at wpois_pct.
  function void fill_poison();
    int unsigned gb = (bus_bytes < 8) ? bus_bytes : 8;
    wpois = new[data.size()];
    foreach (wpois[n]) begin
      wpois[n] = '0;
      if (wpois_pct == 0) continue;
      for (int unsigned g = 0; g < bsn_axi_poison::grans(bus_bytes); g++)
      if (((strb[n] >> (g * gb)) & tb_strb_t'((1 << gb) - 1)) != 0 && $urandom_range(
              99
          ) < wpois_pct)
        wpois[n][g] = 1'b1;
    end
  endfunction

  // ---- AXI address arithmetic (static helpers) ------------------------------------------------
  static function int unsigned clog2_bytes(int unsigned b);
    int unsigned s = 0;
    while ((1 << s) < b) s++;
    return s;
  endfunction

  // Address of beat n.
  static function tb_addr_t beat_addr(tb_addr_t start, bit [7:0] len, bit [2:0] size,
                                      bit [1:0] burst, int unsigned n);
    tb_addr_t nb = tb_addr_t'(1) << size;
    tb_addr_t aligned = (start >> size) << size;
    tb_addr_t tot = nb * (tb_addr_t'(len) + 1);
    tb_addr_t lower;
    tb_addr_t a;
    if (burst == BURST_FIXED_C) return start;
    if (burst == BURST_WRAP_C) begin
      lower = start & ~(tot - 1);
      a     = aligned + tb_addr_t'(n) * nb;
      if (a >= lower + tot) a -= tot;
      return a;
    end
    return (n == 0) ? start : aligned + tb_addr_t'(n) * nb;
  endfunction

  // Active byte lanes of beat n on a bus of bus_bytes.
  static function tb_strb_t lane_mask(tb_addr_t start, bit [7:0] len, bit [2:0] size,
                                      bit [1:0] burst, int unsigned n, int unsigned bus_bytes);
    tb_addr_t    a = beat_addr(start, len, size, burst, n);
    tb_addr_t    aligned = (a >> size) << size;
    int unsigned lo = int'(a & tb_addr_t'(bus_bytes - 1));
    int unsigned hi = int'(aligned & tb_addr_t'(bus_bytes - 1)) + (1 << size) - 1;
    tb_strb_t    m = '0;
    for (int unsigned l = lo; l <= hi && l < bus_bytes; l++) m[l] = 1'b1;
    return m;
  endfunction

  // Address of byte lane l of beat n.
  static function tb_addr_t lane_addr(tb_addr_t beat_a, int unsigned l, int unsigned bus_bytes);
    return (beat_a & ~tb_addr_t'(bus_bytes - 1)) + tb_addr_t'(l);
  endfunction

  // Lowest and highest byte address that the burst touches.
  static function void footprint(tb_addr_t start, bit [7:0] len, bit [2:0] size, bit [1:0] burst,
                                 output tb_addr_t lo, output tb_addr_t hi);
    tb_addr_t nb = tb_addr_t'(1) << size;
    tb_addr_t aligned = (start >> size) << size;
    tb_addr_t tot = nb * (tb_addr_t'(len) + 1);
    case (burst)
      BURST_FIXED_C: begin
        lo = start;
        hi = aligned + nb - 1;
      end
      BURST_WRAP_C: begin
        lo = start & ~(tot - 1);
        hi = lo + tot - 1;
      end
      default: begin
        lo = start;
        hi = aligned + tot - 1;
      end
    endcase
  endfunction

  // Bytes the transaction's data lanes cover. An AtomicCompare's outbound data fills its whole
  // window of total_bytes(), aligned to that size (AXI5: the compare value at the address, the
  // swap value in the other half), whatever its burst type says of the first beat.
  function void get_footprint(output tb_addr_t lo, output tb_addr_t hi);
    if (bsn_axi_amo_alu::is_compare(atop)) begin
      lo = addr & ~(tb_addr_t'(total_bytes()) - 1);
      hi = lo + tb_addr_t'(total_bytes()) - 1;
    end else footprint(addr, len, size, burst, lo, hi);
  endfunction

  function int unsigned total_bytes();
    return (int'(len) + 1) << size;
  endfunction

  // A new transaction with the knobs, request fields, data and strobes of this one. Sequences
  // keep one generator object and clone each result: randomize() on a new object costs a
  // solver setup every time, on a reused one it does not.
  function bsn_axi_txn clone();
    bsn_axi_txn t = new();
    t.bus_bytes        = bus_bytes;
    t.id_lo            = id_lo;
    t.id_hi            = id_hi;
    t.incr_pct         = incr_pct;
    t.wrap_pct         = wrap_pct;
    t.excl_pct         = excl_pct;
    t.narrow_pct       = narrow_pct;
    t.long_pct         = long_pct;
    t.single_pct       = single_pct;
    t.unaligned_pct    = unaligned_pct;
    t.partial_strb_pct = partial_strb_pct;
    t.max_len          = max_len;
    t.wpois_pct        = wpois_pct;
    t.qos_lo           = qos_lo;
    t.qos_hi           = qos_hi;
    t.copy_req(this);
    t.page_ofs = page_ofs;
    t.ini      = ini;
    t.data     = data;
    t.strb     = strb;
    t.wpois    = wpois;
    return t;
  endfunction

  // Copy of the request fields (no data, no expectations).
  function void copy_req(bsn_axi_txn t);
    dir       = t.dir;
    id        = t.id;
    addr      = t.addr;
    len       = t.len;
    size      = t.size;
    burst     = t.burst;
    lock      = t.lock;
    cache     = t.cache;
    prot      = t.prot;
    qos       = t.qos;
    atop      = t.atop;
    bus_bytes = t.bus_bytes;
  endfunction

  function void exp_clear();
    exp_val.delete();
    exp_pois.delete();
    exp_cnt.delete();
    exp_head.delete();
  endfunction

  function void exp_push(tb_addr_t a, bit [7:0] v, bit p = 1'b0);
    int unsigned k = exp_cnt.exists(a) ? exp_cnt[a] : 0;
    exp_val[{5'(k), a}] = v;
    if (p) exp_pois[{5'(k), a}] = 1'b1;
    exp_cnt[a] = k + 1;
  endfunction

  // Next expected byte at address a; returns 0 if none is left.
  function bit exp_pop(tb_addr_t a, output bit [7:0] v, output bit p);
    int unsigned h = exp_head.exists(a) ? exp_head[a] : 0;
    v = '0;
    p = 1'b0;
    if (!exp_cnt.exists(a) || h >= exp_cnt[a]) return 1'b0;
    v           = exp_val[{5'(h), a}];
    p           = exp_pois.exists({5'(h), a});
    exp_head[a] = h + 1;
    return 1'b1;
  endfunction

  // Expected bytes that have not arrived yet.
  function int unsigned exp_left();
    int unsigned n = 0;
    foreach (exp_cnt[a]) n += exp_cnt[a] - (exp_head.exists(a) ? exp_head[a] : 0);
    return n;
  endfunction

  function bit same_req(bsn_axi_txn t);
    return dir == t.dir && id == t.id && addr == t.addr && len == t.len && size == t.size &&
        burst == t.burst && lock == t.lock && cache == t.cache && prot == t.prot && qos == t.qos &&
        atop == t.atop;
  endfunction

  function string sprint();
    return $sformatf(
        "%s id=%0h addr=%010h len=%0d size=%0d burst=%0d lock=%0d qos=%0d uid=%0d",
        dir == AXI_WR ? (atop != 0 ? $sformatf(
            "AT%02h", atop
        ) : "WR") : "RD",
        id,
        addr,
        len,
        size,
        burst,
        lock,
        qos,
        uid
    );
  endfunction
endclass
