// Map walk reads near queue operations, pushout answer times and refused pops, for the walk, storm and pick tests
module utm_tb_walk_cover
  import utm_pkg::*;
  import utm_test_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
          utm_adm_if    adm,
          utm_pop_if    pop,
          utm_unlink_if unlink,
          utm_qlink_if  qlink,
          utm_class_if  cls,
          utm_po_if     po,
          utm_cfg_if    cfg
);

  localparam int Recent = 8;

  class_t published[NumQueues];
  longint read_at[NumQueues];
  longint taken[WalkKinds][NumQueues][Recent];
  int taken_next[WalkKinds][NumQueues];
  queue_t pop_queue[$];
  longint pop_cycle[$];
  queue_t unlink_queue[$];
  longint unlink_cycle[$];
  longint request_cycle;
  int victims;
  logic pending;

  function automatic void count(int kind, int offset);
    if (offset >= WalkOffsetLow && offset <= WalkOffsetHigh)
      walk_offsets[kind][offset-WalkOffsetLow]++;
  endfunction

  // An operation completed on queue q, taken in cycle t. A walk read that
  // came earlier is counted here, a later one when it comes.
  function automatic void operation(int kind, int q, longint t);
    if (read_at[q] >= 0) count(kind, int'(read_at[q] - t));
    taken[kind][q][taken_next[kind][q]] = t;
    taken_next[kind][q] = (taken_next[kind][q] + 1) % Recent;
    last_operation[kind][q] = t;
    if (utm_tb_pkg::debug)
      utm_tb_pkg::note($sformatf(
                       "walk monitor: %s of queue %0d taken in cycle %0d",
                       (kind == WalkNearPop) ? "pop" : (kind == WalkNearUnlink) ? "unlink" : "link",
                       q,
                       t
                       ));
  endfunction

  function automatic void walk_read(int q, longint t);
    for (int kind = 0; kind < WalkKinds; kind++) begin
      for (int i = 0; i < Recent; i++) begin
        if (taken[kind][q][i] >= 0 && t - taken[kind][q][i] <= WalkOffsetHigh)
          count(kind, int'(t - taken[kind][q][i]));
      end
    end
    read_at[q] = t;
    walk_read_cycle[q] = t;
    if (utm_tb_pkg::debug)
      utm_tb_pkg::note(
          $sformatf(
          "walk monitor: queue %0d read in cycle %0d, moves to class %0d", q, t, cls.queue_class[q]
          ));
  endfunction

  // The signals sampled at an edge are those of the cycle that the edge ends,
  // numbered by the testbench's cycle count before it steps
  always @(posedge clk) begin
    automatic longint now = utm_tb_pkg::cycle;
    if (rst_n !== 1'b1) begin
      for (int q = 0; q < NumQueues; q++) begin
        // The reset map, not the published one, because this edge clears the
        // map and a reset of one edge would take its old classes for a walk
        published[q] = reset_queue_class(q);
        read_at[q] = -1;
        for (int kind = 0; kind < WalkKinds; kind++) begin
          taken_next[kind][q] = 0;
          for (int i = 0; i < Recent; i++) taken[kind][q][i] = -1;
        end
      end
      pop_queue.delete();
      pop_cycle.delete();
      unlink_queue.delete();
      unlink_cycle.delete();
      victims = 0;
      run_active = 0;
      link_waiting = 0;
      pending = 0;
    end else begin

      // Operations, each at the cycle the queue manager took it
      if (pop.done) begin
        if (pop_queue.size() == 0) utm_tb_pkg::fail("walk monitor: pop outcome with no pop taken");
        else begin
          automatic queue_t q = pop_queue.pop_front();
          automatic longint t = pop_cycle.pop_front();
          if (pop.accepted) operation(WalkNearPop, int'(q), t);
          else if (log_queue_events) refused_log.push_back('{queue: int'(q), taken: t});
        end
      end
      if (pop.valid && pop.ready) begin
        pop_queue.push_back(pop.queue);
        pop_cycle.push_back(now);
      end
      if (unlink.done) begin
        if (unlink_queue.size() == 0)
          utm_tb_pkg::fail("walk monitor: unlink outcome with no unlink taken");
        else begin
          automatic queue_t q = unlink_queue.pop_front();
          automatic longint t = unlink_cycle.pop_front();
          if (unlink.accepted) operation(WalkNearUnlink, int'(q), t);
        end
      end
      if (unlink.valid && unlink.ready) begin
        unlink_queue.push_back(unlink.queue);
        unlink_cycle.push_back(now);
      end
      if (qlink.valid && qlink.ready) operation(WalkNearLink, int'(qlink.queue), now);

      // The walk switches a queue's class at the end of the cycle after it
      // reads the queue, so the new class shows two cycles after the read
      for (int q = 0; q < NumQueues; q++) begin
        if (cls.queue_class[q] != published[q]) walk_read(q, now - 2);
        published[q] = cls.queue_class[q];
      end

      // Answer to each admission request, by the victims of its run
      if (adm.req_valid && adm.req_ready) begin
        request_cycle = now;
        victims = 0;
      end
      if (po.start) run_active = 1;
      if (po.credit_valid) victims++;
      if (po.done) run_active = 0;
      if (adm.resp_valid) begin
        automatic int slot = (victims > MaxRunVictims) ? MaxRunVictims : victims;
        answer_count[slot]++;
        answer_cycles[slot] += now - request_cycle;
        if (now - request_cycle > answer_longest[slot]) answer_longest[slot] = now - request_cycle;
        if (log_queue_events)
          answer_log.push_back('{request: request_cycle, answer: now});
      end
      link_waiting = qlink.valid && !qlink.ready;
      link_waiting_queue = int'(qlink.queue);

      // What admission was doing when a COMMIT reached it
      if (cfg.ing_pending && !pending) begin
        commit_cycle = now;
        commit_in_run = run_active;
        commit_link_queue = link_waiting ? link_waiting_queue : -1;
      end
      pending = cfg.ing_pending;
    end
  end

endmodule

bind utm_top utm_tb_walk_cover u_walk_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .adm   (adm),
    .pop   (pop),
    .unlink(unlink),
    .qlink (qlink),
    .cls   (cls),
    .po    (po),
    .cfg   (cfg)
);
