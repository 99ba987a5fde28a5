../../rtl/pkg/ldn_pkg.sv
../../rtl/classify/ldn_cls_match.sv
../../rtl/classify/ldn_cls_prio.sv
ldn_cls_prio_formal.sv
ldn_cls_prio_lookup_formal.sv
