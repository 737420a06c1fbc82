-f dv/tb/adapter/tb_adapter.f
-GAGENT_W=128
-GNI_W=128
-GSYNC=0
-GAGENT_PERIOD_PS=2500
-GNOC_PERIOD_PS=1600
