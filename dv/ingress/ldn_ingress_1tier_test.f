-GNUM_TIERS=1
-GCTR_ENTRIES=8192
-F ldn_ingress_test.f
