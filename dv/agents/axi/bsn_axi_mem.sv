// bsn_axi_mem: a sparse byte-addressed memory with a fixed background pattern.
// Function: a byte never written reads as background(address), a hash of the address, so reads
// of untouched memory still carry address-dependent data that a misrouted or misaligned access
// cannot match by chance. Used by the subordinate agent (its memory) and by the reference model
// (its expected image).
class bsn_axi_mem;
  bit [7:0] bytes[tb_addr_t];

  static function bit [7:0] background(tb_addr_t a);
    bit [31:0] h = a[31:0] ^ {a[39:32], 24'h5a5a5a};
    h = h * 32'h9e37_79b1;
    h = h ^ (h >> 15);
    return h[23:16] ^ h[7:0];
  endfunction

  function bit [7:0] read(tb_addr_t a);
    return bytes.exists(a) ? bytes[a] : background(a);
  endfunction

  function void write(tb_addr_t a, bit [7:0] v);
    bytes[a] = v;
  endfunction

  // Bus word of bus_bytes at the bus-aligned address of a.
  function tb_data_t read_word(tb_addr_t a, int unsigned bus_bytes);
    tb_data_t d = '0;
    tb_addr_t base = a & ~tb_addr_t'(bus_bytes - 1);
    for (int unsigned l = 0; l < bus_bytes; l++) d[l*8+:8] = read(base + tb_addr_t'(l));
    return d;
  endfunction

  function void write_word(tb_addr_t a, int unsigned bus_bytes, tb_data_t d, tb_strb_t s);
    tb_addr_t base = a & ~tb_addr_t'(bus_bytes - 1);
    for (int unsigned l = 0; l < bus_bytes; l++) if (s[l]) write(base + tb_addr_t'(l), d[l*8+:8]);
  endfunction
endclass
