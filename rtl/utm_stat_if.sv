// Statistics events for the registers
interface utm_stat_if;
  import utm_pkg::*;

  // Ingress: declared length out of range, or packet discarded on a length error
  logic   len_drop;
  queue_t len_drop_queue;
  logic   discard;
  queue_t discard_queue;

  // Admission: refused arrivals and TUSER class mismatches
  logic   adm_drop;
  queue_t adm_drop_queue;
  logic   lossless_drop;
  logic   mismatch;

  modport ingress(output len_drop, len_drop_queue, discard, discard_queue);
  modport admit(output adm_drop, adm_drop_queue, lossless_drop, mismatch);
  modport regs(
      input len_drop, len_drop_queue, discard, discard_queue, adm_drop, adm_drop_queue,
               lossless_drop, mismatch
  );
endinterface
