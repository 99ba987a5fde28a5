// Stolen slot: a table write or control request takes one accept cycle

interface ldn_steal_if;
  logic req;
  logic gnt;

  modport requester(output req, input gnt);
  modport ingress(input req, output gnt);
endinterface
