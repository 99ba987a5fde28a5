../../rtl/ingress/ldn_gate_compare.sv
ldn_gate_compare_formal.sv
