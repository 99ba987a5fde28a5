// Decisions from the commit stage to the egress queue

interface ldn_dec_if;
  import ldn_pkg::*;

  logic      valid;
  dec_beat_t beat;

  modport source(output valid, output beat);
  modport sink(input valid, input beat);
endinterface
