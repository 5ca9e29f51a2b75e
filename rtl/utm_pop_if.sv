// Pop of a queue head from the scheduler, accepted or refused by the queue manager
interface utm_pop_if;
  import utm_pkg::*;

  logic   valid;
  logic   ready;
  queue_t queue;

  // Outcome, a one-cycle strobe after the pop is taken
  logic   done;
  logic   accepted;

  modport sched(output valid, queue, input ready, done, accepted);
  modport qmgr(input valid, queue, output ready, done, accepted);
endinterface
