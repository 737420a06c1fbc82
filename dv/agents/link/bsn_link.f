+incdir+dv/model
dv/model/bsn_route_model_pkg.sv
+incdir+dv/agents/link
dv/agents/link/bsn_link_pkg.sv
dv/agents/link/bsn_router_flit_mon.sv
dv/agents/link/bsn_router_flit_mon_bind.sv
