-f rtl/bsn_pkg.f
-f rtl/bsn_common.f
