// Report producer port, one or two records per beat
interface ldw_rec_if;
  import ldw_pkg::*;

  logic      valid;
  logic      ready;
  rec_beat_t beat;

  modport producer(output valid, output beat, input ready);
  modport consumer(input valid, input beat, output ready);
endinterface
