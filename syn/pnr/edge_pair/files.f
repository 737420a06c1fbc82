-f rtl/bsn_edge_pair.f
