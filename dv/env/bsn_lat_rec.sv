// bsn_lat_rec: time stamps of one read followed by bsn_lat_trace, in ps of simulation time.
// Points: 0 AR handshake at the initiator port, 1 request head leaves the initiator NI, 2 request
// head enters the target NI, 3 AR handshake at the target port, 4 first R beat at the target port,
// 5 head of the first response packet leaves the target NI, 6 that head enters the initiator NI,
// 7 first R beat at the initiator port. A point not yet seen is -1.
class bsn_lat_rec;
  localparam int unsigned NUM_POINTS = 8;
  longint            t                                      [NUM_POINTS];
  bit          [7:0] axi_id;  // ARID at the initiator port
  bit          [7:0] tgt_id;  // ARID at the target port
  int unsigned       tag;  // initiator NI transaction index
  bit          [3:0] axqos;  // AxQOS of the request header

  function new();
    foreach (t[k]) t[k] = -1;
  endfunction

  function bit complete();
    foreach (t[k]) if (t[k] < 0) return 1'b0;
    return 1'b1;
  endfunction
endclass
