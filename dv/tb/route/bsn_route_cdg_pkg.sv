// bsn_route_cdg_pkg: the channel-dependency check of the fault-aware routing function
// (bsn_route_cdg) and of multicast replication (bsn_route_cdg_mcast), for the route_cdg build.
package bsn_route_cdg_pkg;
  import bsn_pkg::*;
  import bsn_route_model_pkg::*;

  `include "bsn_route_cdg.svh"
  `include "bsn_route_cdg_mcast.svh"
endpackage
