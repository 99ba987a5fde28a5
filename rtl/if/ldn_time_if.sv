// Time base between the ingress and the policy sweeper

interface ldn_time_if;
  import ldn_pkg::*;

  logic [TS_W-1:0] now;
  logic            gate_req;
  logic [TS_W-1:0] gate_ts;
  logic [TS_W-1:0] gate_now;
  logic [TS_W-1:0] t_done;
  logic            gate_busy;

  modport ingress(
      output now,
      output gate_req,
      output gate_ts,
      output gate_now,
      input t_done,
      input gate_busy
  );
  modport policy(
      input now,
      input gate_req,
      input gate_ts,
      input gate_now,
      output t_done,
      output gate_busy
  );
endinterface
