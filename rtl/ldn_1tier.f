// One tier, events and statistics
-GNUM_TIERS=1
-F ldn.f
