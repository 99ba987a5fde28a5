../../rtl/pkg/ldn_pkg.sv
../../rtl/classify/ldn_cls_match.sv
../../rtl/classify/ldn_cls_prio.sv
../common/ldn_tb_check_pkg.sv
ldn_cls_match_tb.sv
