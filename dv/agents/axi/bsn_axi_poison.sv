// bsn_axi_poison: the poison stimulus and the granule arithmetic that the agents and the
// reference model share (AMBA AXI5 poison: one bit per 64 data bits, a narrower beat takes the
// bit of the 64-bit granule its lanes lie in).
// Read poison: a subordinate poisons granule G (byte address bits [39:3]) of every data beat it
// returns when r_hit(G) is set: a hash of G and r_seed below r_pct percent. The stimulus is
// random across granules and fixed for a granule while r_seed stays, so the model knows the
// poison that every byte of a read carried from the subordinate without pairing target bursts
// with initiator bursts. Write poison is random per transaction (bsn_axi_txn.wpois).
class bsn_axi_poison;
  static int unsigned r_pct = 0;  // percentage of poisoned granules on R, 0: none
  static bit [31:0] r_seed = 32'h1234_5678;

  // Granules of a bus of bus_bytes (at least one).
  static function int unsigned grans(int unsigned bus_bytes);
    return (bus_bytes < 8) ? 1 : bus_bytes / 8;
  endfunction

  // The subordinates' read poison of the granule that holds byte address a.
  static function bit r_hit(tb_addr_t a);
    bit [63:0] h = {24'h0, a[39:3], 3'b0} ^ {32'h0, r_seed};
    if (r_pct == 0) return 1'b0;
    h = h * 64'h9e37_79b9_7f4a_7c15;
    h = h ^ (h >> 29);
    return (h[47:32] % 100) < r_pct;
  endfunction
endclass
