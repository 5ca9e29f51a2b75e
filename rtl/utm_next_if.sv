// Next-packet request from dequeue to the scheduler
interface utm_next_if;
  import utm_pkg::*;

  // Held until the popped packet is handed over
  logic req;

  modport deq(output req);
  modport sched(input req);
endinterface
