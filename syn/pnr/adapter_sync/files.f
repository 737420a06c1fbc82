-f rtl/bsn_adapter.f
syn/pnr/adapter_sync/bsn_ep_adapter_sync_top.sv
