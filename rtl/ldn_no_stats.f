// Three tiers and events, no statistics
+define+LDN_NO_STATS
-F ldn.f
