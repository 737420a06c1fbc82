-f rtl/bsn_router.f
dv/lint/bsn_mesh_lint_top.sv
