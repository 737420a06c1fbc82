// Package of the adapter bring-up test: AXI4 beat address and byte-lane rules (written from the
// AMBA AXI specification, independently of the RTL), the initial memory pattern that the
// subordinate model and the manager's reference memory share, the address regions that the
// subordinate answers with an error, and the transaction class.
package bsn_adapter_smoke_pkg;

  localparam int unsigned BURST_FIXED = 0;
  localparam int unsigned BURST_INCR = 1;
  localparam int unsigned BURST_WRAP = 2;

  localparam int unsigned RESP_OKAY = 0;
  localparam int unsigned RESP_EXOKAY = 1;
  localparam int unsigned RESP_SLVERR = 2;
  localparam int unsigned RESP_DECERR = 3;

  // The subordinate answers DECERR above this address (nothing is written or read there).
  localparam longint unsigned DECERR_BASE = 64'h4000_0000;
  // Ordinary traffic stays in this window, so that footprints can be tracked in a bitmap.
  localparam int unsigned MEM_WINDOW = 65536;

  // Errors found by any part of the test bench.
  int unsigned errors = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR: %s", msg);
  endfunction

  // Address of beat i of a burst.
  function automatic longint unsigned beat_addr(longint unsigned addr, int unsigned len,
                                                int unsigned size, int unsigned burst,
                                                int unsigned i);
    longint unsigned bytes = 64'd1 << size;
    longint unsigned aligned = addr & ~(bytes - 1);
    longint unsigned wrap = bytes * (len + 1);
    longint unsigned base = addr & ~(wrap - 1);
    if ((burst == BURST_FIXED) || (i == 0)) return addr;
    if (burst == BURST_WRAP) return base + ((aligned + i * bytes - base) & (wrap - 1));
    return aligned + i * bytes;
  endfunction

  // Byte lanes of a beat on a bus of bus_bytes: from the beat address up to the end of its
  // 2**size window (the first beat of an unaligned burst starts above the window's base).
  function automatic void beat_lanes(longint unsigned a, int unsigned size, int unsigned bus_bytes,
                                     output int unsigned lo, output int unsigned hi);
    longint unsigned bytes = 64'd1 << size;
    longint unsigned aligned = a & ~(bytes - 1);
    longint unsigned bus_base = a & ~longint'(bus_bytes - 1);
    lo = int'(a - bus_base);
    hi = int'(aligned + bytes - 1 - bus_base);
  endfunction

  // Content of a byte that no test has written.
  function automatic byte unsigned init_byte(longint unsigned a);
    return byte'((a * 8'h9d) ^ (a >> 8) ^ 8'h5a);
  endfunction

  `include "bsn_adapter_smoke_txn.sv"

endpackage
