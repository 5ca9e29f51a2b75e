// Per-queue state and completed operations published by the queue manager
interface utm_qstate_if;
  import utm_pkg::*;

  // Queue registers, as left by the last completed operation
  logic [NumQueues-1:0] nonempty;
  cell_t head[NumQueues];
  len_t head_length[NumQueues];
  cell_t tail[NumQueues];
  len_t tail_length[NumQueues];
  count_t pkt_count[NumQueues];
  count_t cell_count[NumQueues];

  // Completed operations, one-cycle strobes with the queue and cells moved.
  // Each strobe comes in the cycle after its check against link_hold or the pop
  // slack, so admission folds every operation checked before a decision into E.
  logic link_done;
  queue_t link_queue;
  pkt_cells_t link_cells;
  logic pop_done;
  queue_t pop_queue;
  pkt_cells_t pop_cells;
  logic unlink_done;
  queue_t unlink_queue;
  pkt_cells_t unlink_cells;

  // Packets outside every list
  logic writing_valid;
  cell_t writing_first;
  logic [1:0] reading_valid;
  cell_t reading_first[2];

  modport qmgr(
      output nonempty, head, head_length, tail, tail_length, pkt_count, cell_count,
      output link_done, link_queue, link_cells, pop_done, pop_queue, pop_cells, unlink_done,
               unlink_queue, unlink_cells,
      output writing_valid, writing_first, reading_valid, reading_first
  );
  modport user(
      input nonempty, head, head_length, tail, tail_length, pkt_count, cell_count,
      input link_done, link_queue, link_cells, pop_done, pop_queue, pop_cells, unlink_done,
               unlink_queue, unlink_cells,
      input writing_valid, writing_first, reading_valid, reading_first
  );
endinterface
