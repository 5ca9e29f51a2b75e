// Configuration from the registers, with the apply handshakes of COMMIT
interface utm_cfg_if;
  import utm_pkg::*;

  // Ingress side: shadow copies, applied by admission at an admission boundary
  class_t shadow_map[NumQueues];
  class_pool_cfg_t shadow_pool[NumClasses];
  logic ing_pending;
  logic ing_refused;
  logic ing_applied;

  // Egress side: active copies, loaded from the shadow on the scheduler's apply strobe
  class_sched_cfg_t class_sched[NumClasses];
  logic [QuantumWidth-1:0] queue_quantum[NumQueues];
  port_sched_cfg_t port;
  logic egr_pending;
  logic egr_apply;

  modport regs(
      output shadow_map, shadow_pool, ing_pending,
      input ing_refused, ing_applied,
      output class_sched, queue_quantum, port, egr_pending,
      input egr_apply
  );
  modport admit(input shadow_map, shadow_pool, ing_pending, output ing_refused, ing_applied);
  modport sched(input class_sched, queue_quantum, port, egr_pending, output egr_apply);
  modport deq(input port);
endinterface
