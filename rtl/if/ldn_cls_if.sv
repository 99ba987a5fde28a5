// Classification lookup: key in at stage 1, profile out at stage 5

interface ldn_cls_if;
  import ldn_pkg::*;

  logic                    req_valid;
  logic     [TENANT_W-1:0] req_tenant;
  logic     [ ROUTE_W-1:0] req_route;
  logic     [METHOD_W-1:0] req_method;
  logic     [  SEED_W-1:0] seed;
  profile_t                profile;

  modport ingress(
      output req_valid,
      output req_tenant,
      output req_route,
      output req_method,
      output seed,
      input profile
  );
  modport classify(
      input req_valid,
      input req_tenant,
      input req_route,
      input req_method,
      input seed,
      output profile
  );
endinterface
