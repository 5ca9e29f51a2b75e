// Popped packet handed to dequeue, and its release once read
interface utm_pkt_if;
  import utm_pkg::*;

  // Handoff, a one-cycle strobe that dequeue always takes
  logic valid;
  pkt_desc_t desc;

  // Last read of a packet done, a one-cycle strobe
  logic released;
  cell_t released_first;

  modport qmgr(output valid, desc, input released, released_first);
  modport deq(input valid, desc, output released, released_first);
endinterface
