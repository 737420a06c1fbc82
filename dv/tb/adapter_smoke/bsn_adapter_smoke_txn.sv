// One AXI4 burst of the adapter bring-up test, as the agent issues it: request fields, the W
// data and strobes per beat (writes), and the response that the subordinate's address map gives.
// Included in bsn_adapter_smoke_pkg.
class bsn_adapter_smoke_txn;
  bit                    is_write;
  int unsigned           id;
  longint unsigned       addr;
  int unsigned           len;
  int unsigned           size;
  int unsigned           burst;
  bit              [3:0] cache;
  bit                    lock;
  // Per beat, per byte lane of the agent bus (writes).
  byte unsigned          wdata    [][];
  bit                    wstrb    [][];
  // Per beat, per byte lane: the expected read data (reads); exp_valid marks checked lanes.
  byte unsigned          rdata    [][];
  bit                    exp_valid[][];

  // Response that the subordinate model gives to this burst.
  function int unsigned exp_resp();
    if (addr >= DECERR_BASE) return RESP_DECERR;
    if (lock) return RESP_EXOKAY;
    return RESP_OKAY;
  endfunction

  // Random burst on a bus of bus_bytes. Whole transactions are drawn with $urandom (the fixed
  // seed of the run makes them repeatable); 4 KB crossings are avoided by shortening INCR.
  function void draw(int unsigned bus_bytes, bit write, int unsigned id_max);
    int unsigned     r;
    int unsigned     max_size = $clog2(bus_bytes);
    longint unsigned bytes;
    is_write = write;
    id       = $urandom_range(id_max, 0);
    r        = $urandom_range(99, 0);
    burst    = (r < 60) ? BURST_INCR : (r < 80) ? BURST_WRAP : BURST_FIXED;
    size     = ($urandom_range(1, 0) == 1) ? max_size : $urandom_range(max_size, 0);
    cache    = 4'($urandom_range(15, 0));
    lock     = 1'b0;
    case (burst)
      BURST_WRAP:  len = (2 << $urandom_range(3, 0)) - 1;
      BURST_FIXED: len = $urandom_range(7, 0);
      default: begin
        r = $urandom_range(99, 0);
        len = (r < 60) ?
            $urandom_range(15, 0) : (r < 90) ? $urandom_range(63, 16) : $urandom_range(255, 64);
      end
    endcase
    addr  = longint'($urandom_range(MEM_WINDOW - 1, 0));
    bytes = 64'd1 << size;
    if (burst == BURST_WRAP) addr = addr & ~(bytes - 1);
    if ($urandom_range(9, 0) == 0) addr = DECERR_BASE + addr;
    if (burst == BURST_INCR) begin
      // Stay within the 4 KB page of the first beat.
      while ((len > 0) && ((((addr & ~(bytes - 1)) + (len + 1) * bytes - 1) >> 12) != (addr >> 12)))
      len = len / 2;
      if ((((addr & ~(bytes - 1)) + (len + 1) * bytes - 1) >> 12) != (addr >> 12))
        addr = addr & ~(bytes - 1);
    end
    // An exclusive access: one aligned beat.
    if ((burst == BURST_INCR) && ($urandom_range(19, 0) == 0)) begin
      lock = 1'b1;
      len  = 0;
      addr = addr & ~(bytes - 1);
    end
  endfunction

  // W data with random strobes inside each beat's lanes (mostly all set).
  function void fill_wdata(int unsigned bus_bytes);
    int unsigned lo;
    int unsigned hi;
    wdata = new[len + 1];
    wstrb = new[len + 1];
    for (int unsigned i = 0; i <= len; i++) begin
      wdata[i] = new[bus_bytes];
      wstrb[i] = new[bus_bytes];
      beat_lanes(beat_addr(addr, len, size, burst, i), size, bus_bytes, lo, hi);
      for (int unsigned b = 0; b < bus_bytes; b++) begin
        wdata[i][b] = byte'($urandom);
        wstrb[i][b] = (b >= lo) && (b <= hi) && ($urandom_range(7, 0) != 0);
      end
    end
  endfunction

  // Byte addresses that the burst touches.
  function void footprint(int unsigned bus_bytes, ref bit touched[longint unsigned]);
    int unsigned     lo;
    int unsigned     hi;
    longint unsigned a;
    for (int unsigned i = 0; i <= len; i++) begin
      a = beat_addr(addr, len, size, burst, i);
      beat_lanes(a, size, bus_bytes, lo, hi);
      for (int unsigned b = lo; b <= hi; b++) touched[(a&~longint'(bus_bytes-1))+b] = 1'b1;
    end
  endfunction
endclass
