// Three tiers and statistics, no events
+define+LDN_NO_EVENT
-F ldn.f
