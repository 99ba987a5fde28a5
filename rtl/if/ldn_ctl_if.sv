// Control requests from the register file into the pipeline

interface ldn_ctl_if;
  import ldn_pkg::*;

  logic                    valid;
  logic                    ready;
  op_e                     op;
  logic [    DIGEST_W-1:0] digest;
  logic [    TENANT_W-1:0] tenant;
  logic [     ROUTE_W-1:0] route;
  logic [    METHOD_W-1:0] method;
  logic [POLICY_IDX_W-1:0] policy;

  modport requester(
      output valid,
      input ready,
      output op,
      output digest,
      output tenant,
      output route,
      output method,
      output policy
  );
  modport ingress(
      input valid,
      output ready,
      input op,
      input digest,
      input tenant,
      input route,
      input method,
      input policy
  );
endinterface
