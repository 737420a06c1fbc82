// bsn_route_model_pkg: the reference model of the fabric's routing function with a fault map
// (node bypass and detour XY routing), shared by the top-level model, the per-hop checker of
// the routers and the channel-dependency test. It depends on the shared definitions and the
// configuration packages only, so every build that has the routers can use it.
package bsn_route_model_pkg;
  import bsn_pkg::*;

  // One hop of a path: the router, the port and VC the head entered it on, and the port and VC
  // it leaves on.
  typedef struct {
    int unsigned node;
    port_e       in_port;
    vc_t         in_vc;
    port_e       out_port;
    vc_t         out_vc;
  } route_hop_t;

  typedef int unsigned uint_arr_t[];

  `include "bsn_route_model.sv"
endpackage
