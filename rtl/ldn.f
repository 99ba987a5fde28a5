// Default build: three tiers, events and statistics
-F ldn_core.f
top/ldn_top.sv
