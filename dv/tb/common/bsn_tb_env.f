// Top-level environment of the RTL builds: its packages and the router probes bound into RTL.
-f dv/tb/common/bsn_tb_env_pkgs.f
dv/tb/common/bsn_tb_router_probe.sv
dv/tb/common/bsn_tb_router_probe_bind.sv
dv/assert/bsn_qch_port_chk.sv
