-GCTR_ENTRIES=8192
-F ldn_ctr_bank_test.f
