// Channel-dependency test of the fault-aware routing function (dv/tb/route): the shared and
// configuration packages, the routing model and its check; no RTL module.
--timescale 1ps/1ps
-f rtl/bsn_pkg.f
+incdir+dv/model
+incdir+dv/tb/route
dv/model/bsn_route_model_pkg.sv
dv/tb/route/bsn_route_cdg_pkg.sv
dv/tb/route/bsn_route_cdg_tb.sv
--top-module bsn_route_cdg_tb
