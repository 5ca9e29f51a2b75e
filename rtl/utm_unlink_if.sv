// Tail eviction from pushout, refused if the named victim is no longer the tail
interface utm_unlink_if;
  import utm_pkg::*;

  logic   valid;
  logic   ready;
  queue_t queue;
  cell_t  victim;

  // In the cycle after ready, high when the unlink is to take effect. Low only
  // for a speculative unlink whose run was not started, which is then refused.
  logic   confirm;

  // Outcome, a one-cycle strobe two cycles after the request is taken
  logic   done;
  logic   accepted;
  cell_t  victim_first;
  cell_t  victim_last;
  len_t   victim_length;

  modport pushout(
      output valid, queue, victim, confirm,
      input ready, done, accepted, victim_first, victim_last, victim_length
  );
  modport qmgr(
      input valid, queue, victim, confirm,
      output ready, done, accepted, victim_first, victim_last, victim_length
  );
endinterface
