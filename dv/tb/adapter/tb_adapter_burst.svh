// One agent burst (AW with its W beats, or AR) with what the conversion model expects of it on
// the NI side (parts, NI W beats, NI beat addresses), the mapping of agent beats onto NI beats
// for responses, the expected responses, and its progress at the agent.
class tb_adapter_burst;
  int unsigned serial;
  bit write;
  req_t req;
  data_t wdata[];
  strb_t wstrb[];

  // Expectations (tb_adapter_conv).
  req_t parts[$];  // NI bursts, in issue order
  w_beat_t ni_w[$];  // NI W beats, in issue order (writes)
  addr_t ni_addr[$];  // address of every NI beat of all parts, in order
  int unsigned map_first[];  // agent beat i is made of NI beats map_first[i] ..
  int unsigned map_count[];  // .. map_first[i] + map_count[i] - 1
  logic [1:0] exp_rresp[];
  logic [1:0] exp_bresp;

  // Byte range that the burst addresses (for the overlap rule of the generator).
  longint unsigned lo;
  longint unsigned hi;

  // Progress at the agent.
  int unsigned r_beats;
  int unsigned w_beats;
  bit w_done;
  longint unsigned w_done_time;

  function addr_t beat_addr(int unsigned i);
    return tb_adapter_axi::beat_addr(req.addr, req.len, req.size, req.burst, i);
  endfunction

  // Byte range addressed by the burst.
  function void set_range();
    longint unsigned nbytes;
    longint unsigned container;
    nbytes = 1 << req.size;
    case (req.burst)
      BURST_FIXED: begin
        lo = req.addr;
        hi = tb_adapter_axi::align(req.addr, nbytes) + nbytes - 1;
      end
      BURST_WRAP: begin
        container = (req.len + 1) * nbytes;
        lo        = tb_adapter_axi::align(req.addr, container);
        hi        = lo + container - 1;
      end
      default: begin
        lo = req.addr;
        hi = tb_adapter_axi::align(req.addr, nbytes) + (req.len + 1) * nbytes - 1;
      end
    endcase
  endfunction

  function bit overlaps(tb_adapter_burst o);
    return (lo <= o.hi) && (o.lo <= hi);
  endfunction

  function string str();
    return $sformatf("#%0d %s %s", serial, write ? "write" : "read", tb_adapter_axi::req_str(req));
  endfunction
endclass
