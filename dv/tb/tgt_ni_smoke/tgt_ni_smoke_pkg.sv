// tgt_ni_smoke_pkg: the request transaction of the target-NI bring-up test and the memory model
// functions that the test's subordinate and its response checker share.
// One request packet as an initiator NI would send it: class (request VC), source, tag, stream,
// QoS, the AXI header of the packet and, for a write, its beats. The whole transaction is drawn
// at once by randomize_req() with $urandom (fixed seeds through +verilator+seed).
package tgt_ni_smoke_pkg;
  import bsn_pkg::*;

  // Address windows of the test subordinate: bits [33:32] select the response code.
  localparam int unsigned WIN_LSB = 32;

  function automatic axi_resp_e window_resp(addr_t a);
    case (a[WIN_LSB+:2])
      2'd1:    return RESP_SLVERR;
      2'd2:    return RESP_DECERR;
      default: return RESP_OKAY;
    endcase
  endfunction

  // Read data of the byte address of a beat.
  function automatic logic [127:0] beat_pattern(addr_t a);
    logic [31:0] w;
    w = a[31:0] ^ {a[39:32], 24'h5a3c00};
    return {w ^ 32'h9e37_79b9, ~w, w + 32'h0101_0101, {w[15:0], w[31:16]}};
  endfunction

  class tgt_ni_req;
    int unsigned         id;
    bit                  is_write;
    bit                  hi;  // request VC 1
    coord_t              src_x;
    coord_t              src_y;
    logic        [  5:0] tag;
    logic        [  3:0] stream;
    logic        [  1:0] qos;
    logic        [  3:0] axqos;
    addr_t               addr;
    int unsigned         len;
    logic        [  2:0] size;
    axi_burst_e          burst;
    logic        [  3:0] cache;
    logic        [  2:0] prot;
    logic        [127:0] wdata                                                  [MAX_PKT_BEATS];
    logic        [ 15:0] wstrb                                                  [MAX_PKT_BEATS];
    axi_resp_e           exp_resp;
    bit          [ 15:0] beats_seen;
    longint              t_hdr;  // time of the deciding header flit on the link
    longint              t_w0;  // time of the first W beat flit on the link

    // Draws the transaction. The address is unique per request (id in bits [31:12]), the
    // burst stays within its 4 KB page, and bits [33:32] pick the response window. AxLEN is
    // drawn from min_len to max_len.
    function void randomize_req(int unsigned req_id, bit write, bit high, coord_t sx, coord_t sy,
                                logic [5:0] t, logic [3:0] st, int unsigned min_len,
                                int unsigned max_len, int unsigned flit_w, int unsigned err_pct);
      int unsigned bytes;
      int unsigned beats_in_page;
      int unsigned ofs;
      id            = req_id;
      is_write      = write;
      hi            = high;
      src_x         = sx;
      src_y         = sy;
      tag           = t;
      stream        = st;
      qos           = high ? 2'(2 + $urandom_range(1)) : 2'($urandom_range(1));
      axqos         = {qos, 2'($urandom_range(3))};
      len           = (min_len == 0) ? $urandom_range(max_len) : $urandom_range(max_len, min_len);
      bytes         = flit_w / 8;
      size          = 3'($clog2(bytes));
      burst         = BURST_INCR;
      cache         = 4'($urandom_range(15));
      prot          = 3'($urandom_range(7));
      beats_in_page = 4096 / bytes;
      ofs           = $urandom_range(beats_in_page - (len + 1));
      addr          = '0;
      addr[31:12]   = 20'(req_id);
      addr[11:0]    = 12'(ofs * bytes);
      if ($urandom_range(99) < err_pct) begin
        addr[WIN_LSB+:2] = 2'(1 + $urandom_range(1));
      end
      exp_resp   = window_resp(addr);
      beats_seen = '0;
      for (int b = 0; b < MAX_PKT_BEATS; b++) begin
        wdata[b] = {$urandom, $urandom, $urandom, $urandom};
        wstrb[b] = 16'($urandom);
      end
    endfunction

    function addr_t beat_addr(int unsigned b);
      return addr + addr_t'(b << size);
    endfunction
  endclass

  `include "tgt_ni_rsp_lane_model.svh"

endpackage
