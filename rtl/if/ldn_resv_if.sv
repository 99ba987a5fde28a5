// Space reserved at acceptance, held off through TREADY

interface ldn_resv_if;
  logic accept;
  logic hold;

  modport ingress(output accept, input hold);
  modport owner(input accept, output hold);
endinterface
