// bsn_qos_tb_txn: one AXI4 request of the manager on the regulator's up port: address-channel
// fields and, for a write, its W beats. Randomized whole with $urandom (lengths and sizes from
// the test's knobs); short_w sends a write's W data as one beat with WLAST (used only to reach
// the byte counters' saturation quickly, the regulator counts AxLEN and AxSIZE, not beats). A
// write with a non-zero atop is an AXI5 atomic (AWATOP); the test that sets it picks its ID.
class bsn_qos_tb_txn;
  bit                        is_wr;
  axi_req_t                  req;
  bit       [DATA_W_MAX-1:0] data    [];
  bit       [STRB_W_MAX-1:0] strb    [];
  bit                        short_w;
  bit       [           5:0] atop;

  function new(bit is_wr);
    this.is_wr = is_wr;
  endfunction

  // A random request of len and size within the given ranges (size at most max_size).
  function void rand_fill(int unsigned len_max, int unsigned max_size, int unsigned bus_bytes);
    int unsigned nb;
    req.id    = 8'($urandom);
    req.addr  = {8'($urandom), 32'($urandom)};
    req.len   = 8'($urandom_range(len_max, 0));
    req.size  = 3'($urandom_range(max_size, 0));
    req.burst = 2'($urandom_range(1, 0));
    req.lock  = 1'b0;
    req.cache = 4'($urandom);
    req.prot  = 3'($urandom);
    req.qos   = 4'($urandom);
    if (!is_wr) return;
    nb   = short_w ? 1 : int'(req.len) + 1;
    data = new[nb];
    strb = new[nb];
    foreach (data[i]) begin
      data[i] = {$urandom, $urandom, $urandom, $urandom};
      strb[i] = STRB_W_MAX'({$urandom});
      if (bus_bytes < STRB_W_MAX) strb[i] &= (STRB_W_MAX'(1) << bus_bytes) - 1;
    end
  endfunction

  // Set AxLEN and AxSIZE and size the W data to match (random data, all strobes of the port).
  function void set_len(int unsigned len, int unsigned size, int unsigned bus_bytes);
    int unsigned nb;
    req.len  = 8'(len);
    req.size = 3'(size);
    if (!is_wr) return;
    nb   = short_w ? 1 : len + 1;
    data = new[nb];
    strb = new[nb];
    foreach (data[i]) begin
      data[i] = {$urandom, $urandom, $urandom, $urandom};
      strb[i] = (bus_bytes < STRB_W_MAX) ? (STRB_W_MAX'(1) << bus_bytes) - 1 : '1;
    end
  endfunction

  function int unsigned bytes();
    return req_bytes(req);
  endfunction
endclass
