// Class state published by admission: active map, counters, holds and pop slack
interface utm_class_if;
  import utm_pkg::*;

  // Active queue-to-class map
  class_t queue_class[NumQueues];

  // Per-class occupancy (charged, not yet released) and in-flight cells
  count_t occupancy[NumClasses];
  count_t in_flight[NumClasses];
  count_t total;

  // Links into queues of held classes wait
  logic [NumClasses-1:0] link_hold;

  // Pops of classes below slack_class must fit in slack_cells while slack_active.
  // The queue manager checks a pop in the cycle before its pop_done strobe.
  // slack_cells excludes every limited pop strobed before this cycle, and the
  // queue manager takes out the one it strobes in this cycle.
  logic slack_active;
  class_t slack_class;
  logic signed [CountWidth:0] slack_cells;

  // While walk_guard is high, no pop of walk_queue or of the queue after it
  // (modulo NumQueues) is granted. Both are registered.
  logic walk_guard;
  queue_t walk_queue;

  modport admit(
      output queue_class, occupancy, in_flight, total, link_hold, slack_active, slack_class,
                slack_cells, walk_guard, walk_queue
  );
  modport user(
      input queue_class, occupancy, in_flight, total, link_hold, slack_active, slack_class,
               slack_cells, walk_guard, walk_queue
  );
endinterface
