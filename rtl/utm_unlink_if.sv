// Tail eviction from pushout, refused if the named victim is no longer the tail
interface utm_unlink_if;
  import utm_pkg::*;

  logic   valid;
  logic   ready;
  queue_t queue;
  cell_t  victim;

  // Outcome, a one-cycle strobe after the request is taken
  logic   done;
  logic   accepted;
  cell_t  victim_first;
  cell_t  victim_last;
  len_t   victim_length;

  modport pushout(
      output valid, queue, victim,
      input ready, done, accepted, victim_first, victim_last, victim_length
  );
  modport qmgr(
      input valid, queue, victim,
      output ready, done, accepted, victim_first, victim_last, victim_length
  );
endinterface
