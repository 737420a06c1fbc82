-f rtl/bsn_adapter.f
syn/pnr/inv_adapter_sync/bsn_ep_inv_adapter_sync_top.sv
