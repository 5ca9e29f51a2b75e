// Unit testbench of the buffer manager and the queue manager

module tb;
  import utm_pkg::*;
  import qmgr_tb_pkg::*;

  localparam int unsigned Seed = 32'h5eed_0001;
  localparam int unsigned CycleLimit = 400_000;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned OutcomeLatency = 6;
  localparam int unsigned FreeLatency = 32;
  localparam int SlackLow = -2;
  localparam int SlackHigh = 12;
  localparam int SpliceChains = (NumCells >= 64) ? 8 : 4;
  localparam int SpliceStall = 20;
  localparam int MinSpliceHold = 4;
  localparam int PopHoldLimit = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  utm_cell_if cells ();
  utm_linkrd_if linkrd ();
  utm_splice_if discard_splice ();
  utm_splice_if release_splice ();
  utm_splice_if pushout_splice ();
  utm_qlink_if qlink ();
  utm_pop_if pop ();
  utm_unlink_if unlink ();
  utm_pkt_if pkt ();
  utm_class_if cls ();
  utm_qstate_if qstate ();

  qmgr_unit u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cells         (cells),
      .linkrd        (linkrd),
      .discard_splice(discard_splice),
      .release_splice(release_splice),
      .pushout_splice(pushout_splice),
      .qlink         (qlink),
      .pop           (pop),
      .unlink        (unlink),
      .pkt           (pkt),
      .cls           (cls.user),
      .qstate        (qstate)
  );

  Rng rng = new(Seed);
  QueueModel queues = new();
  CellModel owner = new();

  // Cycle watchdog
  int unsigned cycle_count = 0;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > CycleLimit) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle_count);
      $fatal(1, "watchdog");
    end
  end

  // Handshakes of the last driven cycle
  typedef struct {
    bit    reset;
    bit    take;
    cell_t take_cell;
    bit    chain;
    cell_t chain_cell;
    cell_t chain_next;
    bit    open;
    cell_t open_first;
    bit    link;
    int    link_queue;
    cell_t link_first;
    cell_t link_last;
    len_t  link_length;
    bit    link_held;
    bit    pop;
    int    pop_queue;
    bit    unlink;
    int    unlink_queue;
    cell_t unlink_victim;
    bit    unlink_asked;
    bit    unlink_confirm;
    bit    pop_asked;
    bit    walk_guard;
    int    walk_queue;
    bit    splice[3];
    bit    splice_waiting[3];
    cell_t splice_first[3];
    cell_t splice_last[3];
    bit    read;
    cell_t read_cell;
    bit    released;
    cell_t released_first;
    bit    slack_active;
    int    slack_class;
  } capture_t;

  capture_t seen;

  // Expected outcomes in issue order
  Expectation link_expect[$];
  Expectation pop_expect[$];
  Expectation unlink_expect[$];

  // Admission stand-in
  class_t queue_class[NumQueues];
  logic [NumClasses-1:0] link_hold;
  bit slack_active;
  int slack_class;
  int slack_register;
  int slack_true;
  int slack_debit;
  int slack_debit_late;
  int slack_timer;
  int hold_timer[NumClasses];

  // Pop taken last cycle, checked against the slack in this one
  bit pop_checking;
  int pop_checking_queue;

  // Unlink taken last cycle, confirmed or not in this one
  bit unlink_checking;
  int unlink_checking_queue;
  cell_t unlink_checking_victim;
  bit stage_confirm;
  bit taken_confirm;
  bit directed_confirm = 1;

  // Map walk guard of the admission stand-in
  int guard_rate;  // per mille
  int guard_step;
  bit walk_guard;
  int walk_queue;
  int count_guarded_pops;
  int count_unconfirmed;

  // Pop and unlink judged in this cycle, for a pop offered in the same cycle
  bit ahead_valid;
  int ahead_queue;
  bit behind_valid;
  int behind_queue;
  bit behind_evicted;
  bit behind_emptied;
  bit unlink_before;

  // Pops taken right behind an unlink of their queue
  int count_pops_behind_unlink;
  int count_pops_behind_eviction;
  int count_pops_behind_last;

  // Wait of the offered pop, counted outside the walk guard
  bit pop_waiting;
  int pop_wait_queue;
  int pop_wait;
  int pop_wait_behind;
  bit pop_wait_close;
  bit pop_wait_reported;
  int longest_pop_wait;
  int count_pop_waits;
  int count_pop_waits_close;

  // Marks expected
  bit writing_valid;
  cell_t writing_first;
  cell_t reading_set[$];

  // Free cell liveness
  int free_starved;

  // Splice requests held at a full queue, per burst
  int splice_wait_run[3];
  int hold_longest[3];
  int hold_all;

  // Event counts for the summary
  int count_links;
  int count_pops;
  int count_pops_empty;
  int count_pops_slack;
  int count_unlinks;
  int count_unlinks_refused;
  int count_splices[3];
  int count_held_waits;
  int count_splice_waits[3];
  int count_all_splices_waiting;
  int count_buffer_full;
  int peak_queued;

  // Agent knobs, in percent
  bit agents_on = 0;
  int start_rate;
  int take_rate;
  int discard_rate;
  int pop_rate;
  int pop_wait_done;
  int unlink_rate;
  int stale_rate;
  int read_rate;
  int noise_rate;
  int hold_rate;  // per mille, per class
  int slack_rate;
  int empty_pop_rate;

  // Writer state
  typedef enum {
    WriterIdle,
    WriterTaking,
    WriterLinking,
    WriterDiscarding
  } writer_e;

  writer_e writer_state;
  int writer_queue;
  len_t writer_length;
  int writer_needed;
  int writer_taken;
  cell_t writer_first;
  cell_t writer_prev;

  // Scheduler state
  bit scheduler_active;
  int scheduler_queue;

  // Dequeue state
  Packet deq_list[$];
  int deq_read_index;
  bit deq_releasing;
  bit deq_release_strobe;
  cell_t deq_release_first;

  // Pushout state
  bit pushout_active;
  int pushout_queue;
  cell_t pushout_victim;
  int pushout_gap;
  bit pushout_confirm;
  int spec_rate;
  int follow_rate;
  int own_rate;
  bit unlink_pace;
  Packet victims[$];

  // Drive every input to its idle value
  task automatic drive_idle();
    cells.free_take = 1'b0;
    cells.chain_valid = 1'b0;
    cells.chain_cell = '0;
    cells.chain_next = '0;
    linkrd.rd_valid = 1'b0;
    linkrd.rd_cell = '0;
    discard_splice.valid = 1'b0;
    discard_splice.first = '0;
    discard_splice.last = '0;
    release_splice.valid = 1'b0;
    release_splice.first = '0;
    release_splice.last = '0;
    pushout_splice.valid = 1'b0;
    pushout_splice.first = '0;
    pushout_splice.last = '0;
    qlink.open_valid = 1'b0;
    qlink.open_first = '0;
    qlink.valid = 1'b0;
    qlink.queue = '0;
    qlink.first = '0;
    qlink.last = '0;
    qlink.length = '0;
    pop.valid = 1'b0;
    pop.queue = '0;
    unlink.valid = 1'b0;
    unlink.queue = '0;
    unlink.victim = '0;
    unlink.confirm = unlink_checking ? stage_confirm : (agents_on ? rng.chance(50) : 1'b1);
    pkt.released = 1'b0;
    pkt.released_first = '0;
    for (int q = 0; q < NumQueues; q++) cls.queue_class[q] = queue_class[q];
    for (int k = 0; k < NumClasses; k++) begin
      cls.occupancy[k] = '0;
      cls.in_flight[k] = '0;
    end
    cls.total = '0;
    cls.link_hold = link_hold;
    cls.slack_active = slack_active;
    cls.slack_class = class_t'(slack_class);
    cls.slack_cells = (CountWidth + 1)'(slack_register);
    cls.walk_guard = walk_guard;
    cls.walk_queue = queue_t'(walk_queue);
  endtask

  // Model and checks

  function automatic void clear_model();
    queues.clear();
    owner.clear();
    link_expect.delete();
    pop_expect.delete();
    unlink_expect.delete();
    writing_valid = 0;
    reading_set.delete();
    slack_active = 0;
    slack_register = 0;
    slack_true = 0;
    slack_debit = 0;
    slack_debit_late = 0;
    slack_timer = 0;
    pop_checking = 0;
    unlink_checking = 0;
    ahead_valid = 0;
    behind_valid = 0;
    unlink_before = 0;
    pop_waiting = 0;
    walk_guard = 0;
    walk_queue = 0;
    guard_step = 0;
    link_hold = '0;
    foreach (hold_timer[k]) hold_timer[k] = 0;
    free_starved = 0;
    foreach (splice_wait_run[s]) splice_wait_run[s] = 0;
  endfunction

  function automatic void check_queue(int q, queue_view_t v, string when);
    if (int'(qstate.pkt_count[q]) !== v.pkt_count || int'(qstate.cell_count[q]) !== v.cell_count ||
        qstate.nonempty[q] !== (v.pkt_count !== 0)) begin
      fail($sformatf(
           "%s: queue %0d holds %0d packets, %0d cells (nonempty %0b), model %0d, %0d",
           when,
           q,
           qstate.pkt_count[q],
           qstate.cell_count[q],
           qstate.nonempty[q],
           v.pkt_count,
           v.cell_count
           ));
    end else if (v.pkt_count !== 0 && (qstate.head[q] !== v.head ||
                                      qstate.head_length[q] !== v.head_length ||
                                      qstate.tail[q] !== v.tail ||
                                      qstate.tail_length[q] !== v.tail_length)) begin
      fail($sformatf(
           "%s: queue %0d head %0d/%0d tail %0d/%0d, model %0d/%0d %0d/%0d",
           when,
           q,
           qstate.head[q],
           qstate.head_length[q],
           qstate.tail[q],
           qstate.tail_length[q],
           v.head,
           v.head_length,
           v.tail,
           v.tail_length
           ));
    end
  endfunction

  function automatic bit in_reading(cell_t first);
    foreach (reading_set[i]) if (reading_set[i] == first) return 1;
    return 0;
  endfunction

  // Requests taken in the last cycle, in the order the design executes them
  bit trace = 0;

  function automatic void apply_requests();
    int taken = int'(seen.link) + int'(seen.pop) + int'(seen.unlink);
    if (trace) begin
      if (seen.link)
        $display(
            "%0d link q%0d %0d..%0d len %0d",
            cycle_count,
            seen.link_queue,
            seen.link_first,
            seen.link_last,
            seen.link_length
        );
      if (seen.pop) $display("%0d pop q%0d", cycle_count, seen.pop_queue);
      if (seen.unlink)
        $display("%0d unlink q%0d victim %0d", cycle_count, seen.unlink_queue, seen.unlink_victim);
    end
    if (taken > 1) fail("more than one queue operation taken in one cycle");

    // The pop taken last cycle goes first, as no other operation can reach its queue
    ahead_valid = 0;
    if (pop_checking) begin
      Expectation e = new();
      int q = pop_checking_queue;
      e.queue = q;
      e.accepted = 0;
      if (queues.size(q) != 0) begin
        int need = int'(cells_of(queues.head(q).length));
        e.limited = seen.slack_active && (int'(queue_class[q]) < seen.slack_class);
        if (!e.limited || need <= slack_true) begin
          e.accepted = 1;
          e.pkt = queues.take_head(q);
          if (e.limited) slack_true -= need;
          count_pops++;
        end else begin
          count_pops_slack++;
        end
      end else begin
        count_pops_empty++;
      end
      e.view = queues.view(q);
      pop_expect.push_back(e);
      pop_checking = 0;
      ahead_valid  = 1;
      ahead_queue  = q;
    end
    apply_unlink();

    if (seen.take) begin
      cell_t one[$];
      one.push_back(seen.take_cell);
      owner.move(one, CellFree, CellWriting, "free take");
      owner.chain[seen.take_cell] = -1;
    end

    if (seen.chain) begin
      if (owner.state[seen.chain_cell] != CellWriting || owner.state[seen.chain_next] != CellWriting) begin
        fail($sformatf(
             "testbench chained cells %0d -> %0d it does not own", seen.chain_cell, seen.chain_next
             ));
      end
      owner.chain[seen.chain_cell] = int'(seen.chain_next);
    end

    if (seen.open) begin
      writing_valid = 1;
      writing_first = seen.open_first;
    end

    if (qlink.valid && !seen.link && seen.link_held) count_held_waits++;
    if (seen.link) begin
      Packet p = new();
      Expectation e = new();
      count_links++;
      if (seen.link_held) fail($sformatf("link into held queue %0d taken", seen.link_queue));
      p.queue  = seen.link_queue;
      p.first  = seen.link_first;
      p.last   = seen.link_last;
      p.length = seen.link_length;
      if (!owner.walk(
              p.first, p.last, MaxPktCells, p.cells
          ) || p.cells.size() != int'(cells_of(
              p.length
          ))) begin
        fail($sformatf("testbench linked a broken chain %0d..%0d", p.first, p.last));
      end
      owner.move(p.cells, CellWriting, CellQueued, "link");
      queues.append(p);
      e.queue = p.queue;
      e.accepted = 1;
      e.pkt = p;
      e.view = queues.view(p.queue);
      link_expect.push_back(e);
      if (writing_valid && writing_first == p.first) writing_valid = 0;
    end

    if (seen.pop) begin
      pop_checking = 1;
      pop_checking_queue = seen.pop_queue;
    end

    if (seen.pop && behind_valid && seen.pop_queue == behind_queue) begin
      count_pops_behind_unlink++;
      if (behind_evicted) count_pops_behind_eviction++;
      if (behind_emptied) count_pops_behind_last++;
    end
    check_pop_wait();
    unlink_before = seen.unlink;

    if (seen.pop && seen.walk_guard &&
        (seen.pop_queue == seen.walk_queue || seen.pop_queue == (seen.walk_queue + 1) % NumQueues))
      fail($sformatf(
           "pop of queue %0d taken while the walk guards %0d", seen.pop_queue, seen.walk_queue));
    if (seen.pop_asked && !seen.pop && seen.walk_guard) count_guarded_pops++;

    if (seen.unlink) begin
      unlink_checking = 1;
      unlink_checking_queue = seen.unlink_queue;
      unlink_checking_victim = seen.unlink_victim;
      stage_confirm = taken_confirm;
    end
  endfunction

  // Unlink in its descriptor cycle, which went ahead of every other request
  // of that cycle. An unconfirmed one is refused and leaves no trace.
  function automatic void apply_unlink();
    Expectation e = new();
    int q = unlink_checking_queue;
    bit holds;
    behind_valid = 0;
    if (!unlink_checking) begin
      if (seen.unlink_asked && !seen.unlink) fail("unlink request not taken");
      return;
    end
    e.queue = q;
    e.accepted = 0;
    if (!seen.unlink_confirm) begin
      count_unconfirmed++;
    end else if (queues.size(q) != 0 && queues.tail(q).first == unlink_checking_victim) begin
      e.accepted = 1;
      e.pkt = queues.take_tail(q);
      count_unlinks++;
    end else begin
      count_unlinks_refused++;
    end
    if (trace) $display("%0d unlink q%0d confirm %0b", cycle_count, q, seen.unlink_confirm);
    e.view = queues.view(q);
    unlink_expect.push_back(e);
    unlink_checking = 0;
    behind_valid = 1;
    behind_queue = q;
    behind_evicted = e.accepted;
    behind_emptied = e.accepted && queues.size(q) == 0;

    // Only an unlink of the same queue that takes effect may hold the next one back
    holds = e.accepted && seen.unlink_queue == q;
    if (seen.unlink_asked && !seen.unlink && !holds)
      fail($sformatf("unlink of queue %0d not taken", seen.unlink_queue));
  endfunction

  // An offered pop waits only while an unlink or a link is taken in its cycle,
  // the walk guard covers its queue, dequeue holds two packets, or a pop of its
  // queue is in its descriptor cycle, accepted or not. Counted without the
  // last three, it is taken within PopHoldLimit cycles, as long as no two
  // unlinks are taken back to back, which pushout never does but the agents may.
  function automatic void check_pop_wait();
    bit guarded = seen.walk_guard && (seen.pop_queue == seen.walk_queue ||
                                      seen.pop_queue == (seen.walk_queue + 1) % NumQueues);
    bit fresh = !pop_waiting || seen.pop_queue != pop_wait_queue;
    bit pop_ahead = ahead_valid && ahead_queue == seen.pop_queue;

    // Dequeue takes two packets at most. A packet counts from the cycle after
    // its pop through the cycle of its release, and a refused pop counts too.
    bit dequeue_full = reading_set.size() + pop_expect.size() >= 2;

    if (!seen.pop_asked) begin
      pop_waiting = 0;
      return;
    end
    if (fresh) begin
      pop_waiting = 1;
      pop_wait_queue = seen.pop_queue;
      pop_wait = 0;
      pop_wait_behind = 0;
      pop_wait_close = 0;
      pop_wait_reported = 0;
    end else if (seen.unlink && unlink_before) begin
      pop_wait_close = 1;
    end

    if (seen.pop) begin
      pop_waiting = 0;
      if (pop_wait == 0) return;
      count_pop_waits++;
      if (pop_wait_close) count_pop_waits_close++;
      else if (pop_wait > longest_pop_wait) longest_pop_wait = pop_wait;
      return;
    end
    if (guarded || dequeue_full || pop_ahead) return;
    pop_wait++;
    if (behind_valid && behind_evicted && behind_queue == seen.pop_queue) pop_wait_behind++;

    if (!seen.unlink && !seen.link && !pop_wait_reported) begin
      pop_wait_reported = 1;
      if (behind_valid && behind_evicted && behind_queue == seen.pop_queue)
        fail($sformatf(
             "pop of queue %0d held in the descriptor cycle of an eviction from its queue",
             seen.pop_queue
             ));
      else
        fail($sformatf(
             "pop of queue %0d held with no unlink or link taken, outside the walk guard",
             seen.pop_queue
             ));
    end
    if (pop_wait > PopHoldLimit && !pop_wait_close && !pop_wait_reported) begin
      pop_wait_reported = 1;
      fail($sformatf(
           "pop of queue %0d held for %0d cycles outside the walk guard, more than %0d, %0d of them in the descriptor cycle of an eviction from its queue",
           seen.pop_queue,
           pop_wait,
           PopHoldLimit,
           pop_wait_behind
           ));
    end
  endfunction

  // Splices and releases taken in the last cycle
  function automatic void apply_returns();
    string names[3] = '{"discard", "release", "pushout"};
    cell_state_e from[3] = '{CellWriting, CellReading, CellEvicted};
    for (int s = 0; s < 3; s++) begin
      if (seen.splice[s]) begin
        cell_t span[$];
        if (!owner.walk(seen.splice_first[s], seen.splice_last[s], NumCells, span)) begin
          fail($sformatf(
               "%s splice %0d..%0d is not one chain",
               names[s],
               seen.splice_first[s],
               seen.splice_last[s]
               ));
        end
        if (trace)
          $display(
              "%0d %s splice %0d..%0d %p",
              cycle_count,
              names[s],
              seen.splice_first[s],
              seen.splice_last[s],
              span
          );
        owner.move(span, from[s], CellFree, $sformatf("%s splice", names[s]));
        count_splices[s]++;
      end
    end

    if (seen.released) begin
      int found = -1;
      foreach (reading_set[i]) if (reading_set[i] == seen.released_first) found = i;
      if (found < 0)
        fail($sformatf("release of %0d, which is not being read", seen.released_first));
      else reading_set.delete(found);
    end
  endfunction

  // Outcomes seen in this cycle
  function automatic void check_outcomes();
    if (qstate.link_done) begin
      if (link_expect.size() == 0) begin
        fail("link_done with no link taken");
      end else begin
        Expectation e = link_expect.pop_front();
        if (int'(qstate.link_queue) != e.queue || qstate.link_cells != cells_of(e.pkt.length)) begin
          fail($sformatf(
               "link_done queue %0d cells %0d, expected %0d, %0d",
               qstate.link_queue,
               qstate.link_cells,
               e.queue,
               cells_of(
                   e.pkt.length
               )
               ));
        end
        check_queue(e.queue, e.view, "after link");
      end
    end

    if (pkt.valid && !(pop.done && pop.accepted))
      fail("packet handed over without an accepted pop");

    if (pop.done) begin
      if (pop_expect.size() == 0) begin
        fail("pop done with no pop taken");
      end else begin
        Expectation e = pop_expect.pop_front();
        if (pop.accepted !== e.accepted) begin
          fail($sformatf(
               "pop of queue %0d accepted=%0b, expected %0b", e.queue, pop.accepted, e.accepted));
        end else if (e.accepted) begin
          if (!pkt.valid || pkt.desc.first !== e.pkt.first || pkt.desc.last !== e.pkt.last ||
              pkt.desc.length !== e.pkt.length || pkt.desc.queue !== queue_t'(e.queue) ||
              pkt.desc.klass !== queue_class[e.queue]) begin
            fail($sformatf(
                 "pop of queue %0d handed %0d..%0d len %0d q %0d class %0d, expected %0d..%0d len %0d",
                 e.queue,
                 pkt.desc.first,
                 pkt.desc.last,
                 pkt.desc.length,
                 pkt.desc.queue,
                 pkt.desc.klass,
                 e.pkt.first,
                 e.pkt.last,
                 e.pkt.length
                 ));
          end
          if (!qstate.pop_done || int'(qstate.pop_queue) != e.queue || qstate.pop_cells != cells_of(
                  e.pkt.length
              )) begin
            fail($sformatf("pop_done strobe wrong for queue %0d", e.queue));
          end
          if (e.limited) slack_debit += int'(cells_of(e.pkt.length));
          if (trace)
            $display("%0d handoff %0d..%0d %p", cycle_count, e.pkt.first, e.pkt.last, e.pkt.cells);
          owner.move(e.pkt.cells, CellQueued, CellReading, "pop");
          if (reading_set.size() >= 2) fail("a third packet handed to dequeue");
          reading_set.push_back(e.pkt.first);
          deq_list.push_back(e.pkt);
        end else if (qstate.pop_done || pkt.valid) begin
          fail("refused pop strobed pop_done or handed a packet");
        end
        if (e.accepted) check_queue(e.queue, e.view, "after pop");
      end
    end else if (qstate.pop_done) begin
      fail("pop_done strobe without pop done");
    end

    if (unlink.done) begin
      if (unlink_expect.size() == 0) begin
        fail("unlink done with no unlink taken");
      end else begin
        Expectation e = unlink_expect.pop_front();
        if (unlink.accepted !== e.accepted) begin
          fail(
              $sformatf(
              "unlink of queue %0d accepted=%0b, expected %0b", e.queue, unlink.accepted, e.accepted
              ));
        end else if (e.accepted) begin
          if (unlink.victim_first !== e.pkt.first || unlink.victim_last !== e.pkt.last ||
              unlink.victim_length !== e.pkt.length) begin
            fail($sformatf(
                 "unlink of queue %0d gave %0d..%0d len %0d, expected %0d..%0d len %0d",
                 e.queue,
                 unlink.victim_first,
                 unlink.victim_last,
                 unlink.victim_length,
                 e.pkt.first,
                 e.pkt.last,
                 e.pkt.length
                 ));
          end
          if (!qstate.unlink_done || int'(qstate.unlink_queue) != e.queue ||
              qstate.unlink_cells != cells_of(
                  e.pkt.length
              )) begin
            fail($sformatf("unlink_done strobe wrong for queue %0d", e.queue));
          end
          owner.move(e.pkt.cells, CellQueued, CellEvicted, "unlink");
          victims.push_back(e.pkt);
        end else if (qstate.unlink_done) begin
          fail("refused unlink strobed unlink_done");
        end
        if (e.accepted) check_queue(e.queue, e.view, "after unlink");
      end
    end else if (qstate.unlink_done) begin
      fail("unlink_done strobe without unlink done");
    end

    foreach (link_expect[i]) link_expect[i].age++;
    foreach (pop_expect[i]) pop_expect[i].age++;
    foreach (unlink_expect[i]) unlink_expect[i].age++;
    if ((link_expect.size() != 0 && link_expect[0].age > OutcomeLatency) ||
        (pop_expect.size() != 0 && pop_expect[0].age > OutcomeLatency) ||
        (unlink_expect.size() != 0 && unlink_expect[0].age > OutcomeLatency)) begin
      fail("an operation was taken and never completed");
      link_expect.delete();
      pop_expect.delete();
      unlink_expect.delete();
    end
  endfunction

  function automatic bit settled();
    return !pop_checking && !unlink_checking && link_expect.size() == 0 &&
        pop_expect.size() == 0 && unlink_expect.size() == 0;
  endfunction

  // State seen in this cycle
  function automatic void check_state();
    int free_cells = owner.count(CellFree);
    int queued = owner.count(CellQueued);

    if (queued > peak_queued) peak_queued = queued;
    if (free_cells == 0) count_buffer_full++;

    if (qstate.writing_valid != writing_valid ||
        (writing_valid && qstate.writing_first != writing_first)) begin
      fail($sformatf(
           "writing mark %0b/%0d, expected %0b/%0d",
           qstate.writing_valid,
           qstate.writing_first,
           writing_valid,
           writing_first
           ));
      writing_valid = qstate.writing_valid;
      writing_first = qstate.writing_first;
    end

    begin
      int marks = int'(qstate.reading_valid[0]) + int'(qstate.reading_valid[1]);
      bit wrong = (marks != reading_set.size());
      for (int slot = 0; slot < 2; slot++) begin
        if (qstate.reading_valid[slot] && !in_reading(qstate.reading_first[slot])) wrong = 1;
      end
      if (wrong)
        fail($sformatf(
             "reading marks %b, expected %0d packets", qstate.reading_valid, reading_set.size()));
    end

    if (cells.free_valid && owner.state[cells.free_cell] != CellFree) begin
      fail($sformatf(
           "free cell %0d offered while %s", cells.free_cell, owner.state[cells.free_cell].name()));
    end
    if (cells.free_valid && free_cells == 0) fail("free cell offered while none is free");
    // Dequeue reads have priority, so only cycles with the read port idle count
    if (cells.free_valid || free_cells == 0) free_starved = 0;
    else if (!seen.read) free_starved++;
    if (free_starved > FreeLatency) begin
      fail($sformatf(
           "%0d cells free but none offered in %0d idle read cycles", free_cells, free_starved));
      free_starved = 0;
    end

    if (seen.read && owner.state[seen.read_cell] == CellReading && owner.chain[seen.read_cell] >= 0) begin
      bit last_cell = 0;
      foreach (deq_list[i]) if (deq_list[i].last == seen.read_cell) last_cell = 1;
      if (!last_cell && linkrd.rd_next !== cell_t'(owner.chain[seen.read_cell])) begin
        fail($sformatf(
             "link of cell %0d read %0d, written %0d",
             seen.read_cell,
             linkrd.rd_next,
             owner.chain[seen.read_cell]
             ));
      end
    end

    // A source waits only while its splice queue is full
    for (int s = 0; s < 3; s++) begin
      if (seen.splice_waiting[s]) begin
        count_splice_waits[s]++;
        splice_wait_run[s]++;
        if (splice_wait_run[s] > hold_longest[s]) hold_longest[s] = splice_wait_run[s];
      end else begin
        splice_wait_run[s] = 0;
      end
    end
    if (seen.splice_waiting[0] && seen.splice_waiting[1] && seen.splice_waiting[2]) begin
      count_all_splices_waiting++;
      hold_all++;
    end

    if (settled()) begin
      for (int q = 0; q < NumQueues; q++) check_queue(q, queues.view(q), "at rest");
    end
  endfunction

  // Admission stand-in: holds, pop slack and its debits
  function automatic void admission_step();
    // Debits reach the slack in the cycle after their strobe
    slack_register -= slack_debit_late;
    slack_debit_late = slack_debit;
    slack_debit = 0;
    if (!agents_on) return;
    for (int k = 0; k < NumClasses; k++) begin
      if (hold_timer[k] > 0) begin
        if (--hold_timer[k] == 0) link_hold[k] = 1'b0;
      end else if (rng.below(1000) < hold_rate) begin
        link_hold[k]  = 1'b1;
        hold_timer[k] = rng.range(4, 120);
      end
    end
    if (walk_guard) begin
      // The cycle before the first step guards queue 0, then one queue a cycle
      guard_step++;
      walk_queue = (guard_step <= NumQueues) ? guard_step - 1 : 0;
      walk_guard = guard_step <= NumQueues;
    end else if (rng.below(
            1000
        ) < guard_rate && writer_state == WriterIdle && !pushout_active && !unlink_checking) begin
      // Like admission, the walk starts with nothing being written and no unlink under way
      walk_guard = 1;
      walk_queue = 0;
      guard_step = 0;
    end
    if (slack_timer > 0) begin
      slack_timer--;
      if (slack_timer == 0) begin
        if (slack_active) begin
          slack_active = 0;
          slack_timer  = -8;
        end
      end
    end else if (slack_timer < 0) begin
      slack_timer++;
    end else if (rng.chance(slack_rate)) begin
      slack_active = 1;
      slack_class = rng.range(1, NumClasses - 1);
      slack_register = rng.range(SlackLow, SlackHigh);
      slack_true = slack_register;
      slack_timer = rng.range(40, 400);
    end
  endfunction

  // Random agents

  function automatic len_t pick_length();
    int longest = int'(MaxLenBytes);
    case (rng.below(
        4
    ))
      0: return len_t'(MinLenBytes);
      1: return len_t'(rng.range(int'(MinLenBytes), int'(CellBytes) * 2));
      2: return len_t'(rng.range(int'(MinLenBytes), longest));
      default: return len_t'(rng.range(int'(MinLenBytes), (longest < 1024) ? longest : 1024));
    endcase
  endfunction

  function automatic int pick_queue();
    if (!rng.chance(empty_pop_rate) && qstate.nonempty != '0) begin
      int q = rng.below(NumQueues);
      repeat (NumQueues) begin
        if (qstate.nonempty[q]) return q;
        q = (q + 1) % NumQueues;
      end
    end
    return rng.below(NumQueues);
  endfunction

  function automatic void writer_drive();
    case (writer_state)
      WriterIdle: begin
        if (rng.chance(start_rate) && !walk_guard) begin
          writer_queue  = rng.below(NumQueues);
          writer_length = pick_length();
          writer_needed = int'(cells_of(writer_length));
          writer_taken  = 0;
          writer_state  = WriterTaking;
        end
      end
      WriterTaking: begin
        if (cells.free_valid && rng.chance(take_rate)) begin
          cells.free_take = 1'b1;
          if (writer_taken == 0) begin
            qlink.open_valid = 1'b1;
            qlink.open_first = cells.free_cell;
            writer_first = cells.free_cell;
          end else begin
            cells.chain_valid = 1'b1;
            cells.chain_cell  = writer_prev;
            cells.chain_next  = cells.free_cell;
          end
          writer_prev = cells.free_cell;
          writer_taken++;
          if (writer_taken == writer_needed) begin
            writer_state = rng.chance(discard_rate) ? WriterDiscarding : WriterLinking;
          end
        end
      end
      WriterLinking: begin
        drive_link(writer_queue, writer_first, writer_prev, writer_length);
      end
      default: begin
        discard_splice.valid = 1'b1;
        discard_splice.first = writer_first;
        discard_splice.last  = writer_prev;
      end
    endcase
  endfunction

  function automatic void scheduler_drive();
    int outstanding = pop_expect.size() + int'(pop_checking);
    if (!scheduler_active) begin
      bit room = (deq_list.size() + outstanding) < 2;
      if (rng.chance(pop_wait_done)) room = room && (outstanding == 0);
      if (room && seen.unlink && rng.chance(follow_rate)) begin
        scheduler_active = 1;
        scheduler_queue  = seen.unlink_queue;
      end else if (room && rng.chance(pop_rate)) begin
        scheduler_active = 1;
        scheduler_queue  = pick_queue();
      end
    end
    if (scheduler_active) begin
      drive_pop(scheduler_queue);
    end
  endfunction

  function automatic void deq_drive();
    if (deq_release_strobe) begin
      pkt.released = 1'b1;
      pkt.released_first = deq_release_first;
      deq_release_strobe = 0;
    end
    if (deq_list.size() == 0) return;
    if (deq_releasing) begin
      release_splice.valid = 1'b1;
      release_splice.first = deq_list[0].first;
      release_splice.last  = deq_list[0].last;
    end else if (deq_read_index < deq_list[0].cells.size() - 1) begin
      if (rng.chance(read_rate)) begin
        linkrd.rd_valid = 1'b1;
        linkrd.rd_cell  = deq_list[0].cells[deq_read_index];
        deq_read_index++;
      end
    end else begin
      deq_releasing = 1;
    end
    if (!linkrd.rd_valid && rng.chance(noise_rate)) begin
      linkrd.rd_valid = 1'b1;
      linkrd.rd_cell  = deq_list[0].cells[rng.below(deq_list[0].cells.size())];
    end
  endfunction

  function automatic void pushout_drive();
    if (victims.size() != 0) begin
      pushout_splice.valid = 1'b1;
      pushout_splice.first = victims[0].first;
      pushout_splice.last  = victims[0].last;
    end
    if (pushout_gap > 0) begin
      pushout_gap--;
    end else if (!pushout_active && !walk_guard && victims.size() < 2 && rng.chance(
            unlink_rate
        )) begin
      pushout_active = 1;
      pushout_queue = (scheduler_active && rng.chance(own_rate)) ? scheduler_queue : pick_queue();
      pushout_victim = rng.chance(stale_rate) ? cell_t'(rng.below(NumCells)) :
          qstate.tail[pushout_queue];
      pushout_confirm = rng.chance(spec_rate) ? rng.chance(50) : 1'b1;
    end
    if (pushout_active) begin
      drive_unlink(pushout_queue, pushout_victim);
    end
  endfunction

  function automatic void agents_drive();
    writer_drive();
    scheduler_drive();
    deq_drive();
    pushout_drive();
  endfunction

  // Agent progress after the handshakes of this cycle
  function automatic void agents_advance();
    if (seen.link && writer_state == WriterLinking) writer_state = WriterIdle;
    if (seen.splice[0] && writer_state == WriterDiscarding) writer_state = WriterIdle;
    if (seen.pop) scheduler_active = 0;
    if (seen.splice[1]) begin
      deq_release_strobe = 1;
      deq_release_first  = deq_list[0].first;
      void'(deq_list.pop_front());
      deq_releasing  = 0;
      deq_read_index = 0;
    end
    // Paced as pushout, the next unlink comes no earlier than this one's answer
    if (seen.unlink) begin
      pushout_active = 0;
      pushout_gap = rng.below(2) + int'(unlink_pace);
    end
    if (seen.splice[2]) void'(victims.pop_front());
  endfunction

  function automatic void agents_clear();
    writer_state = WriterIdle;
    scheduler_active = 0;
    deq_list.delete();
    deq_read_index = 0;
    deq_releasing = 0;
    deq_release_strobe = 0;
    pushout_active = 0;
    pushout_gap = 0;
    victims.delete();
  endfunction

  function automatic string agents_status();
    return $sformatf(
        "writer %s, pop %0b, deq %0d, release %0b, unlink %0b, victims %0d, expected %0d/%0d/%0d",
        writer_state.name(),
        scheduler_active,
        deq_list.size(),
        deq_release_strobe,
        pushout_active,
        victims.size(),
        link_expect.size(),
        pop_expect.size(),
        unlink_expect.size()
    );
  endfunction

  function automatic bit agents_idle();
    return writer_state == WriterIdle && !scheduler_active && deq_list.size() == 0 &&
        !deq_release_strobe && !pushout_active && victims.size() == 0 && settled() &&
        !(seen.link || seen.pop || seen.unlink || seen.splice[1] || seen.splice[2]);
  endfunction

  // Cycle skeleton: begin_cycle, then optional directed drive, then end_cycle

  // One process runs the model and the agents every cycle, so that their
  // code is not copied into every directed step. Directed code drives its
  // requests between the drive and capture events.
  event driven;
  event captured;

  always @(negedge clk) begin
    if (!seen.reset) begin
      apply_requests();
      apply_returns();
      check_outcomes();
      check_state();
    end
    admission_step();
    drive_idle();
    if (agents_on) agents_drive();
    ->driven;
    #1;
    capture();
    ->captured;
  end

  function automatic void capture();
    seen.reset = !rst_n;
    seen.take = cells.free_take && cells.free_valid;
    seen.take_cell = cells.free_cell;
    seen.chain = cells.chain_valid;
    seen.chain_cell = cells.chain_cell;
    seen.chain_next = cells.chain_next;
    seen.open = qlink.open_valid;
    seen.open_first = qlink.open_first;
    seen.link = qlink.valid && qlink.ready;
    seen.link_queue = int'(qlink.queue);
    seen.link_first = qlink.first;
    seen.link_last = qlink.last;
    seen.link_length = qlink.length;
    seen.link_held = link_hold[queue_class[qlink.queue]];
    seen.pop = pop.valid && pop.ready;
    seen.pop_queue = int'(pop.queue);
    seen.unlink = unlink.valid && unlink.ready;
    seen.unlink_queue = int'(unlink.queue);
    seen.unlink_victim = unlink.victim;
    seen.unlink_asked = unlink.valid;
    taken_confirm = agents_on ? pushout_confirm : directed_confirm;
    seen.unlink_confirm = unlink.confirm;
    seen.pop_asked = pop.valid;
    seen.walk_guard = walk_guard;
    seen.walk_queue = walk_queue;
    seen.splice[0] = discard_splice.valid && discard_splice.ready;
    seen.splice_waiting[0] = discard_splice.valid && !discard_splice.ready;
    seen.splice_first[0] = discard_splice.first;
    seen.splice_last[0] = discard_splice.last;
    seen.splice[1] = release_splice.valid && release_splice.ready;
    seen.splice_waiting[1] = release_splice.valid && !release_splice.ready;
    seen.splice_first[1] = release_splice.first;
    seen.splice_last[1] = release_splice.last;
    seen.splice[2] = pushout_splice.valid && pushout_splice.ready;
    seen.splice_waiting[2] = pushout_splice.valid && !pushout_splice.ready;
    seen.splice_first[2] = pushout_splice.first;
    seen.splice_last[2] = pushout_splice.last;
    seen.read = linkrd.rd_valid;
    seen.read_cell = linkrd.rd_cell;
    seen.released = pkt.released;
    seen.released_first = pkt.released_first;
    seen.slack_active = slack_active;
    seen.slack_class = slack_class;
    if (agents_on && !seen.reset) agents_advance();
  endfunction

  task automatic begin_cycle();
    @(driven);
  endtask

  task automatic end_cycle();
    @(captured);
  endtask

  task automatic step(int count = 1);
    repeat (count) begin
      begin_cycle();
      end_cycle();
    end
  endtask

  // Reset, with the model and the agents cleared

  task automatic apply_reset(int length);
    begin_cycle();
    rst_n = 1'b0;
    end_cycle();
    repeat (length) step();
    clear_model();
    agents_clear();
    begin_cycle();
    rst_n = 1'b1;
    end_cycle();
  endtask

  // Waits for the agents to finish what they started
  task automatic quiesce(string label);
    int waited = 0;
    start_rate = 0;
    hold_rate  = 0;
    slack_rate = 0;
    link_hold  = '0;
    foreach (hold_timer[k]) hold_timer[k] = 0;
    slack_active = 0;
    slack_timer  = 0;
    guard_rate   = 0;
    walk_guard   = 0;
    walk_queue   = 0;

    // The writer may need pops to free cells for the packet it has started
    if (pop_rate == 0) pop_rate = 20;
    while (writer_state != WriterIdle) begin
      step();
      if (++waited > 20000) begin
        fail($sformatf("%s: writer did not finish: %s", label, agents_status()));
        return;
      end
    end
    pop_rate = 0;
    unlink_rate = 0;
    while (!agents_idle()) begin
      step();
      if (++waited > 20000) begin
        fail($sformatf("%s: agents did not settle: %s", label, agents_status()));
        return;
      end
    end
    step(4);
  endtask

  task automatic set_rates(int start, int take, int discard, int pops, int wait_done, int unlinks,
                           int stale, int reads, int noise, int holds, int slack, int empty);
    start_rate = start;
    take_rate = take;
    discard_rate = discard;
    pop_rate = pops;
    pop_wait_done = wait_done;
    unlink_rate = unlinks;
    stale_rate = stale;
    read_rate = reads;
    noise_rate = noise;
    hold_rate = holds;
    slack_rate = slack;
    empty_pop_rate = empty;
  endtask

  task automatic random_traffic(string label, int cycles);
    int behind = count_pops_behind_eviction;
    agents_on = 1;
    step(cycles);
    quiesce(label);
    agents_on = 0;
    behind = count_pops_behind_eviction - behind;
    $display("%s: %0d pops right behind an eviction from their queue", label, behind);
    if (follow_rate > 0 && behind == 0)
      fail($sformatf("%s: no pop was taken right behind an eviction from its queue", label));
    follow_rate = 0;
    own_rate = 0;
    unlink_pace = 0;
  endtask

  // Reads and releases of what dequeue holds, then the agents settle
  task automatic quiesce_reads(string label);
    agents_on = 1;
    set_rates(0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 0, 0);
    quiesce(label);
    agents_on = 0;
  endtask

  // Directed helpers, each in its own cycles with the agents off

  // Requests driven in the current cycle
  function automatic void drive_link(int q, cell_t first, cell_t last, len_t length);
    qlink.valid  = 1'b1;
    qlink.queue  = queue_t'(q);
    qlink.first  = first;
    qlink.last   = last;
    qlink.length = length;
  endfunction

  function automatic void drive_pop(int q);
    pop.valid = 1'b1;
    pop.queue = queue_t'(q);
  endfunction

  function automatic void drive_unlink(int q, cell_t victim);
    unlink.valid  = 1'b1;
    unlink.queue  = queue_t'(q);
    unlink.victim = victim;
  endfunction

  // Requests of one queue that were not taken, driven again until they are
  task automatic retry_untaken(int q, cell_t first, cell_t last, len_t length, cell_t victim,
                               bit link_left, bit pop_left, bit unlink_left);
    while (link_left || pop_left || unlink_left) begin
      begin_cycle();
      if (link_left) drive_link(q, first, last, length);
      if (pop_left) drive_pop(q);
      if (unlink_left) drive_unlink(q, victim);
      end_cycle();
      if (seen.link) link_left = 0;
      if (seen.pop) pop_left = 0;
      if (seen.unlink) unlink_left = 0;
    end
  endtask

  task automatic take_cells(int count, output cell_t taken[$]);
    int waited = 0;
    taken.delete();
    while (taken.size() < count) begin
      begin_cycle();
      if (cells.free_valid) begin
        cells.free_take = 1'b1;
        if (taken.size() != 0) begin
          cells.chain_valid = 1'b1;
          cells.chain_cell  = taken[taken.size()-1];
          cells.chain_next  = cells.free_cell;
        end
        taken.push_back(cells.free_cell);
      end
      end_cycle();
      if (++waited > 3 * count + 200) begin
        fail("free cells did not come");
        return;
      end
    end
  endtask

  // Writes a packet of the given length and returns its first and last cells
  task automatic make_packet(len_t length, output cell_t first, output cell_t last);
    cell_t taken[$];
    take_cells(int'(cells_of(length)), taken);
    first = taken[0];
    last  = taken[taken.size()-1];
  endtask

  task automatic link_now(int q, cell_t first, cell_t last, len_t length);
    int waited = 0;
    do begin
      begin_cycle();
      drive_link(q, first, last, length);
      end_cycle();
      if (++waited > 100) begin
        fail("link never taken");
        return;
      end
    end while (!seen.link);
  endtask

  task automatic pop_now(int q);
    int waited = 0;
    do begin
      begin_cycle();
      drive_pop(q);
      end_cycle();
      if (++waited > 100) begin
        fail("pop never taken");
        return;
      end
    end while (!seen.pop);
  endtask

  task automatic unlink_now(int q, cell_t victim);
    int waited = 0;
    do begin
      begin_cycle();
      drive_unlink(q, victim);
      end_cycle();
      if (++waited > 100) begin
        fail("unlink never taken");
        return;
      end
    end while (!seen.unlink);
  endtask

  task automatic discard_now(cell_t first, cell_t last);
    int waited = 0;
    do begin
      begin_cycle();
      discard_splice.valid = 1'b1;
      discard_splice.first = first;
      discard_splice.last  = last;
      end_cycle();
      if (++waited > 100) begin
        fail("discard never taken");
        return;
      end
    end while (!seen.splice[0]);
  endtask

  task automatic add_packet(int q, len_t length);
    cell_t first;
    cell_t last;
    make_packet(length, first, last);
    link_now(q, first, last, length);
  endtask

  // Pops and releases everything handed to dequeue
  task automatic drain_dequeue();
    int waited = 0;
    agents_on = 1;
    set_rates(0, 0, 0, 0, 0, 0, 0, 100, 0, 0, 0, 0);
    while (!agents_idle()) begin
      step();
      if (++waited > 5000) begin
        fail($sformatf("dequeue did not drain: %s", agents_status()));
        break;
      end
    end
    agents_on = 0;
  endtask

  task automatic empty_queues();
    int waited = 0;
    agents_on = 1;
    set_rates(0, 0, 0, 100, 0, 0, 0, 100, 0, 0, 0, 0);
    while (queues.packets() != 0) begin
      step();
      if (++waited > 50 * int'(NumCells) + 1000) begin
        fail($sformatf(
             "queues did not empty: %0d packets left, %s", queues.packets(), agents_status()));
        break;
      end
    end
    pop_rate = 0;
    quiesce("empty queues");
    agents_on = 0;
  endtask

  // Every cell is free or in exactly one queued packet: take every free
  // cell, count them, and hand them back one by one.
  task automatic count_cells(string label);
    cell_t taken[$];
    int quiet = 0;
    int waited = 0;
    int queued = owner.count(CellQueued);
    int free_cells = owner.count(CellFree);
    int in_packets = 0;

    for (int q = 0; q < NumQueues; q++) begin
      for (int i = 0; i < queues.size(q); i++) in_packets += queues.lists[q][i].cells.size();
    end
    if (queued != in_packets || free_cells + queued != int'(NumCells)) begin
      fail($sformatf(
           "%s: model holds %0d free, %0d queued, %0d writing, %0d reading, %0d evicted cells, %0d in packets",
           label,
           free_cells,
           queued,
           owner.count(
               CellWriting
           ),
           owner.count(
               CellReading
           ),
           owner.count(
               CellEvicted
           ),
           in_packets
           ));
    end

    while (quiet < FreeLatency) begin
      begin_cycle();
      if (cells.free_valid) begin
        cells.free_take = 1'b1;
        taken.push_back(cells.free_cell);
        quiet = 0;
      end else begin
        quiet++;
      end
      end_cycle();
      if (++waited > 3 * int'(NumCells) + 1000) break;
    end
    step();
    if (taken.size() != free_cells) begin
      fail($sformatf("%s: %0d free cells taken, model expects %0d", label, taken.size(), free_cells
           ));
    end
    if (owner.count(CellFree) != 0) fail($sformatf("%s: free cells left behind", label));
    $display("%s: %0d cells free, %0d in %0d queued packets", label, taken.size(), queued,
             queues.packets());

    foreach (taken[i]) discard_now(taken[i], taken[i]);
    step(8);
  endtask

  // Directed cases

  task automatic test_link_pop_adjacent();
    cell_t first;
    cell_t last;
    int q = 1 % NumQueues;

    // Link then pop of a one-packet queue
    add_packet(q, len_t'(200));
    make_packet(len_t'(64), first, last);
    begin_cycle();
    drive_link(q, first, last, len_t'(64));
    end_cycle();
    if (!seen.link) fail("directed link not taken");
    pop_now(q);
    step(4);
    drain_dequeue();

    // Pop then link of a one-packet queue
    make_packet(len_t'(300), first, last);
    pop_now(q);
    link_now(q, first, last, len_t'(300));
    step(4);

    // Link and pop asserted together on a one-packet queue
    make_packet(len_t'(129), first, last);
    begin_cycle();
    drive_link(q, first, last, len_t'(129));
    drive_pop(q);
    end_cycle();
    for (int waited = 0; !(seen.link || seen.pop); waited++) begin
      if (waited == 100) begin
        fail("neither the link nor the pop driven together on one queue was taken in 100 cycles");
        break;
      end
      step();
    end
    retry_untaken(q, first, last, len_t'(129), '0, !seen.link, !seen.pop, 0);
    step(4);
    drain_dequeue();
    empty_queues();
  endtask

  task automatic test_unlink_races();
    int q = 2 % NumQueues;
    cell_t victim;

    // Pop and unlink of the only packet in the same cycle
    add_packet(q, len_t'(64));
    step(2);
    victim = qstate.tail[q];
    begin_cycle();
    drive_pop(q);
    drive_unlink(q, victim);
    end_cycle();
    retry_untaken(q, '0, '0, '0, victim, 0, !seen.pop, !seen.unlink);
    step(4);
    drain_dequeue();
    quiesce_reads("pop and unlink together");

    // Pop one cycle ahead of the unlink of the same tail
    add_packet(q, len_t'(500));
    step(2);
    victim = qstate.tail[q];
    pop_now(q);
    unlink_now(q, victim);
    step(4);
    drain_dequeue();

    // Unlinks every two cycles down a queue, with links into the new tail
    for (int i = 0; i < 6; i++) add_packet(q, len_t'(64 + 64 * i));
    step(3);
    for (int i = 0; i < 3; i++) begin
      victim = qstate.tail[q];
      unlink_now(q, victim);
      step();
    end
    begin
      cell_t first;
      cell_t last;
      make_packet(len_t'(64), first, last);
      victim = qstate.tail[q];
      unlink_now(q, victim);
      link_now(q, first, last, len_t'(64));
    end
    step(4);
    quiesce_reads("unlink runs");
    empty_queues();
  endtask

  // Back-to-back links then reads of the entries still in the write queue
  task automatic test_forwarding();
    int q = 3 % NumQueues;
    int r = 0;
    cell_t first[4];
    cell_t last[4];
    for (int i = 0; i < 4; i++) make_packet(len_t'(64 + 64 * i), first[i], last[i]);

    // Link into empty, then unlink it at once
    link_now(q, first[0], last[0], len_t'(64));
    unlink_now(q, first[0]);
    step(4);
    quiesce_reads("unlink after link");

    // Three links into two queues back to back, then pop and unlink at once
    link_now(q, first[1], last[1], len_t'(128));
    link_now(r, first[2], last[2], len_t'(192));
    link_now(q, first[3], last[3], len_t'(256));
    unlink_now(q, first[3]);
    pop_now(q);
    step(4);
    drain_dequeue();
    empty_queues();

    // Link onto a one-packet queue, then pop or unlink after 0 to 3 idle
    // cycles, so the read meets each write still queued or draining
    for (int gap = 0; gap < 4; gap++) begin
      for (int kind = 0; kind < 2; kind++) begin
        cell_t new_first;
        cell_t new_last;
        add_packet(q, len_t'(130));
        make_packet(len_t'(64), new_first, new_last);
        step(4);
        link_now(q, new_first, new_last, len_t'(64));
        step(gap);
        if (kind == 0) pop_now(q);
        else unlink_now(q, new_first);
        settle_directed("link then read");
      end
    end
  endtask

  // Unlinks that are not confirmed, unlinks right behind a pop, priority and the walk guard

  // One request in one cycle, which must be taken or left as the caller says
  task automatic pop_once(int q, bit expect_taken, string what);
    begin_cycle();
    drive_pop(q);
    end_cycle();
    if (seen.pop != expect_taken)
      fail($sformatf("%s: pop of queue %0d taken %0b, expected %0b", what, q, seen.pop, expect_taken
           ));
  endtask

  // A pop that must be taken in its first cycle, driven on if it is not
  task automatic pop_at_once(int q, string what);
    pop_once(q, 1, what);
    if (!seen.pop) pop_now(q);
  endtask

  task automatic unlink_once(int q, cell_t victim, string what);
    begin_cycle();
    drive_unlink(q, victim);
    end_cycle();
    if (!seen.unlink) fail($sformatf("%s: unlink of queue %0d not taken at once", what, q));
  endtask

  task automatic settle_directed(string label);
    step(4);
    drain_dequeue();
    quiesce_reads(label);
    empty_queues();
  endtask

  task automatic test_unlink_confirm();
    int q = 1 % NumQueues;
    cell_t first;
    cell_t last;

    // Not confirmed: the pop of the same queue in the next cycle is not held back
    for (int i = 0; i < 3; i++) add_packet(q, len_t'(64 + 128 * i));
    step(2);
    directed_confirm = 0;
    unlink_once(q, qstate.tail[q], "unconfirmed");
    directed_confirm = 1;
    pop_once(q, 1, "pop behind an unconfirmed unlink");
    step(4);
    if (qstate.pkt_count[q] != count_t'(2)) fail("unconfirmed unlink changed the queue");

    // Not confirmed: a link into the same queue in the next cycle is taken
    make_packet(len_t'(300), first, last);
    directed_confirm = 0;
    unlink_once(q, qstate.tail[q], "unconfirmed");
    directed_confirm = 1;
    begin_cycle();
    drive_link(q, first, last, len_t'(300));
    end_cycle();
    if (!seen.link) fail("link behind an unconfirmed unlink held back");
    step(4);

    // Confirmed: the pop of the same queue is taken in the next cycle and takes
    // the head of what the unlink leaves
    unlink_once(q, qstate.tail[q], "confirmed");
    pop_at_once(q, "pop behind a confirmed unlink");
    step(4);
    if (qstate.pkt_count[q] != count_t'(1))
      fail("confirmed unlink and pop leave other than one packet");
    settle_directed("unlink confirm");
  endtask

  task automatic test_unlink_after_pop();
    int q = 1 % NumQueues;
    cell_t victim;

    // One to three packets, the head popped one cycle before the unlink of the tail
    for (int count = 1; count <= 3; count++) begin
      for (int i = 0; i < count; i++) add_packet(q, len_t'(64 + 200 * i));
      step(2);
      victim = qstate.tail[q];
      pop_now(q);
      unlink_once(q, victim, "unlink behind a pop");
      step(4);
      if (qstate.pkt_count[q] != count_t'((count > 2) ? count - 2 : 0))
        fail($sformatf("unlink behind a pop of %0d packets leaves %0d", count, qstate.pkt_count[q]
             ));
      settle_directed("unlink behind a pop");
    end

    // The pop is refused for lack of slack, so the unlink takes the only packet
    add_packet(q, len_t'(256));
    step(2);
    victim = qstate.tail[q];
    slack_active = 1;
    slack_class = int'(queue_class[q]) + 1;
    slack_register = 0;
    slack_true = 0;
    pop_now(q);
    unlink_once(q, victim, "unlink behind a refused pop");
    step(4);
    slack_active = 0;
    if (qstate.pkt_count[q] != '0) fail("unlink behind a refused pop left the packet");
    settle_directed("unlink behind a refused pop");
  endtask

  // Pops right behind an unlink of their queue, judged after it
  task automatic test_pop_after_unlink();
    int q = 1 % NumQueues;
    int short_cells = int'(cells_of(len_t'(256)));
    cell_t victim;
    cell_t first;
    cell_t last;

    // One to three packets, the tail unlinked one cycle before the pop of the head
    for (int count = 1; count <= 3; count++) begin
      for (int i = 0; i < count; i++) add_packet(q, len_t'(64 + 200 * i));
      step(2);
      unlink_once(q, qstate.tail[q], "eviction ahead of a pop");
      pop_at_once(q, "pop behind an eviction");
      step(4);
      if (qstate.pkt_count[q] != count_t'((count > 2) ? count - 2 : 0))
        fail($sformatf(
             "pop behind an eviction of %0d packets leaves %0d", count, qstate.pkt_count[q]));
      settle_directed("pop behind an eviction");
    end

    // The same behind an unlink that is not confirmed, so the tail stays
    for (int count = 1; count <= 3; count++) begin
      for (int i = 0; i < count; i++) add_packet(q, len_t'(64 + 200 * i));
      step(2);
      directed_confirm = 0;
      unlink_once(q, qstate.tail[q], "unconfirmed unlink ahead of a pop");
      directed_confirm = 1;
      pop_at_once(q, "pop behind an unconfirmed unlink");
      step(4);
      if (qstate.pkt_count[q] != count_t'(count - 1))
        fail(
            $sformatf(
            "pop behind an unconfirmed unlink of %0d packets leaves %0d", count, qstate.pkt_count[q]
            ));
      settle_directed("pop behind an unconfirmed unlink");
    end

    // The same behind a stale victim, the tail moved on by a link
    for (int count = 1; count <= 3; count++) begin
      for (int i = 0; i < count; i++) add_packet(q, len_t'(64 + 200 * i));
      make_packet(len_t'(128), first, last);
      step(2);
      victim = qstate.tail[q];
      link_now(q, first, last, len_t'(128));
      unlink_once(q, victim, "stale unlink ahead of a pop");
      pop_at_once(q, "pop behind a stale unlink");
      step(4);
      if (qstate.pkt_count[q] != count_t'(count))
        fail($sformatf(
             "pop behind a stale unlink of %0d packets leaves %0d", count, qstate.pkt_count[q]));
      settle_directed("pop behind a stale unlink");
    end

    // A limited pop behind an eviction, with the slack of the head's cells and one less
    for (int short_by = 0; short_by < 2; short_by++) begin
      add_packet(q, len_t'(256));
      add_packet(q, len_t'(64));
      step(2);
      slack_active = 1;
      slack_class = int'(queue_class[q]) + 1;
      slack_register = short_cells - short_by;
      slack_true = slack_register;
      unlink_once(q, qstate.tail[q], "eviction ahead of a limited pop");
      pop_at_once(q, "limited pop behind an eviction");
      step(4);
      slack_active = 0;
      if (qstate.pkt_count[q] != count_t'(short_by))
        fail($sformatf(
             "limited pop of %0d cells behind an eviction %0s with %0d cells of slack",
             short_cells,
             short_by ? "taken" : "refused",
             short_cells - short_by
             ));
      settle_directed("limited pop behind an eviction");
    end

    // Unlink, pop and unlink of one queue in three cycles in a row. With two
    // packets the second unlink names the head, which the pop takes first.
    for (int count = 2; count <= 4; count++) begin
      cell_t second;
      bit popped;
      for (int i = 0; i < count; i++) add_packet(q, len_t'(64 + 128 * i));
      step(2);
      second = queues.lists[q][count-2].first;
      unlink_once(q, queues.tail(q).first, "first unlink of a chain");
      pop_once(q, 1, "pop inside a chain of unlinks");
      popped = seen.pop;

      // A pop that was not taken stays offered beside the second unlink
      begin_cycle();
      drive_unlink(q, second);
      if (!popped) drive_pop(q);
      end_cycle();
      if (!seen.unlink) fail("second unlink of a chain not taken at once");
      if (!popped) pop_now(q);
      step(4);
      if (qstate.pkt_count[q] != count_t'((count > 3) ? count - 3 : 0))
        fail($sformatf("unlink, pop and unlink of %0d packets leave %0d", count, qstate.pkt_count[q]
             ));
      settle_directed("unlink, pop and unlink");
    end
  endtask

  // Unlinks of one queue every second cycle, as a pushout run makes them, with
  // links into another queue offered and a pop of the evicted queue first
  // offered at each cycle of the run. Links are offered from the first cycle,
  // the second, or the pop's own cycle.
  task automatic test_pop_hold_bound();
    int q = 2 % NumQueues;
    int r = 3 % NumQueues;
    int victims = (NumCells >= 64) ? 10 : 5;
    int run = 2 * victims - 1;
    int longest = 0;

    for (int link_start = 0; link_start < 3; link_start++) begin
      for (int offset = 0; offset < run - PopHoldLimit; offset++) begin
        cell_t tails[$];
        cell_t link_first[$];
        cell_t link_last[$];
        int first_link = (link_start < 2) ? link_start : offset;
        int waited = -1;

        for (int i = 0; i < victims + 2; i++) add_packet(q, len_t'(64));
        for (int i = 0; i <= victims; i++) begin
          cell_t first;
          cell_t last;
          make_packet(len_t'(64), first, last);
          link_first.push_back(first);
          link_last.push_back(last);
        end
        step(2);
        for (int i = 0; i < victims; i++) tails.push_back(queues.lists[q][victims+1-i].first);

        // The pop is offered on past the run until it is taken
        for (int cycle = 0; cycle < run || (waited < 0 && cycle < run + 100); cycle++) begin
          bit unlinking = cycle < run && (cycle % 2) == 0;
          begin_cycle();
          if (unlinking) drive_unlink(q, tails[cycle/2]);
          if (cycle >= first_link && link_first.size() != 0)
            drive_link(r, link_first[0], link_last[0], len_t'(64));
          if (cycle >= offset && waited < 0) drive_pop(q);
          end_cycle();
          if (unlinking && !seen.unlink)
            fail($sformatf("unlink %0d of a run delayed by a pop or a link", cycle / 2));
          if (seen.link) begin
            void'(link_first.pop_front());
            void'(link_last.pop_front());
          end
          if (seen.pop) waited = cycle - offset;
        end

        if (waited < 0) begin
          fail("pop beside a run of unlinks never taken");
          pop_now(q);
        end else if (waited > PopHoldLimit)
          fail($sformatf(
               "pop offered in cycle %0d of a run of unlinks, links from cycle %0d, taken %0d cycles later",
               offset,
               first_link,
               waited
               ));
        if (waited > longest) longest = waited;

        while (link_first.size() != 0) begin
          link_now(r, link_first[0], link_last[0], len_t'(64));
          void'(link_first.pop_front());
          void'(link_last.pop_front());
        end
        settle_directed("pop beside a run of unlinks");
      end
    end
    $display("pop beside a run of %0d unlinks: taken at most %0d cycles after it was offered",
             victims, longest);
  endtask

  task automatic test_unlink_priority();
    int q = 2 % NumQueues;
    int r = 3 % NumQueues;
    cell_t first;
    cell_t last;

    add_packet(q, len_t'(64));
    add_packet(q, len_t'(64));
    add_packet(r, len_t'(64));
    make_packet(len_t'(128), first, last);
    step(2);
    begin_cycle();
    drive_link(r, first, last, len_t'(128));
    drive_pop(r);
    drive_unlink(q, qstate.tail[q]);
    end_cycle();
    if (!seen.unlink || seen.pop || seen.link) fail("unlink did not go ahead of a pop and a link");
    retry_untaken(r, first, last, len_t'(128), '0, 1, 1, 0);
    settle_directed("unlink priority");
  endtask

  task automatic test_walk_guard();
    for (int q = 0; q < 3; q++) add_packet(q, len_t'(64));
    step(2);

    // A pop of queue 1 waits while the walk is at queue 0 or 1, and goes at queue 2
    walk_guard = 1;
    walk_queue = 0;
    for (int cycle = 0; cycle < 4; cycle++) begin
      if (cycle == 2) walk_queue = 1;
      if (cycle == 3) walk_queue = 2;
      pop_once(1, cycle == 3, "queue 1 under the walk guard");
    end

    // The last step guards queue 0 as well
    walk_queue = NumQueues - 1;
    pop_once(0, 0, "queue 0 under the guard of the last queue");
    pop_once(0, 0, "queue 0 under the guard of the last queue");
    walk_guard = 0;
    walk_queue = 0;
    pop_once(0, 1, "queue 0 after the walk");
    step(4);
    drain_dequeue();

    // A pop beside the guard goes at once
    walk_guard = 1;
    walk_queue = 0;
    pop_once(2, 1, "queue 2 beside the guard");
    walk_guard = 0;
    settle_directed("walk guard");
  endtask

  // The class of a pop moved between its grant and its check, as the map walk
  // does to the last queue just ahead of a pushout request. The check takes the
  // class of its own cycle both ways.
  task automatic test_class_at_check();
    int q = 2 % NumQueues;
    class_t kept = queue_class[q];

    for (int below = 0; below < 2; below++) begin
      add_packet(q, len_t'(64));
      step(2);
      queue_class[q] = below ? class_t'(NumClasses - 1) : '0;
      pop_now(q);
      queue_class[q] = below ? '0 : class_t'(NumClasses - 1);
      slack_active = 1;
      slack_class = NumClasses - 1;
      slack_register = 0;
      slack_true = 0;
      step(3);
      slack_active = 0;
      if (qstate.pkt_count[q] != count_t'(below ? 1 : 0))
        fail($sformatf(
             "pop with its class moved %0s the slack class after the grant %0s",
             below ? "below" : "above",
             below ? "was taken" : "was refused"
             ));
      queue_class[q] = kept;
      settle_directed("class moved after the grant");
    end
  endtask

  // Limited pops of two queues in back-to-back cycles, the second checked while
  // the first is still on its way into the slack, then a pop against a
  // negative slack
  task automatic test_slack_back_to_back();
    int q1 = 1 % NumQueues;
    int q2 = 2 % NumQueues;
    int c1 = int'(cells_of(len_t'(128)));
    int c2 = int'(cells_of(len_t'(192)));
    class_t kept1 = queue_class[q1];
    class_t kept2 = queue_class[q2];

    queue_class[q1] = '0;
    queue_class[q2] = '0;
    for (int short_by = 0; short_by < 2; short_by++) begin
      add_packet(q1, len_t'(128));
      add_packet(q2, len_t'(192));
      step(2);
      slack_active = 1;
      slack_class = NumClasses - 1;
      slack_register = c1 + c2 - short_by;
      slack_true = slack_register;
      pop_once(q1, 1, "first of two limited pops");
      pop_once(q2, 1, "second of two limited pops");
      step(4);
      slack_active = 0;
      if (qstate.pkt_count[q1] != '0)
        fail($sformatf(
             "limited pop of %0d cells refused with %0d cells of slack", c1, c1 + c2 - short_by));
      if (qstate.pkt_count[q2] != count_t'(short_by))
        fail($sformatf(
             "limited pop of %0d cells behind one of %0d %0s with %0d cells of slack",
             c2,
             c1,
             short_by ? "taken" : "refused",
             c1 + c2 - short_by
             ));
      settle_directed("back-to-back limited pops");
    end

    add_packet(q1, len_t'(64));
    step(2);
    slack_active = 1;
    slack_class = NumClasses - 1;
    slack_register = -1;
    slack_true = -1;
    pop_now(q1);
    step(4);
    slack_active = 0;
    if (qstate.pkt_count[q1] != count_t'(1)) fail("limited pop taken against a negative slack");
    settle_directed("negative slack");
    queue_class[q1] = kept1;
    queue_class[q2] = kept2;
  endtask

  // The free list refilled by splices while the prefetch drains it
  task automatic test_free_refill();
    cell_t held[$];
    cell_t taken[$];
    cell_t more[$];
    int groups = 0;

    count_cells("before refill");
    take_cells(int'(NumCells), held);
    step(FreeLatency);
    if (cells.free_valid) fail("free cell offered with every cell taken");

    // One cell back into the empty list, taken as it comes
    discard_now(held[0], held[0]);
    held.delete(0);
    take_cells(1, more);
    foreach (more[i]) taken.push_back(more[i]);

    // One cell back while another splice follows it
    begin_cycle();
    discard_splice.valid = 1'b1;
    discard_splice.first = held[0];
    discard_splice.last  = held[0];
    end_cycle();
    held.delete(0);
    if (!seen.splice[0]) fail("splice into an empty queue refused");
    begin_cycle();
    discard_splice.valid = 1'b1;
    discard_splice.first = held[0];
    discard_splice.last  = held[1];
    end_cycle();
    if (!seen.splice[0]) fail("second splice refused");
    held.delete(0);
    held.delete(0);
    take_cells(3, more);
    foreach (more[i]) taken.push_back(more[i]);

    // Splices of held chains while the writer takes cells
    for (int cycle = 0; cycle < 400 && held.size() > 4; cycle++) begin
      begin_cycle();
      if (rng.chance(40)) begin
        int length = rng.range(1, (held.size() > 4) ? 4 : 1);
        discard_splice.valid = 1'b1;
        discard_splice.first = held[0];
        discard_splice.last  = held[length-1];
      end
      if (cells.free_valid && rng.chance(50)) begin
        cells.free_take = 1'b1;
      end
      end_cycle();
      if (seen.take) taken.push_back(seen.take_cell);
      if (seen.splice[0]) begin
        while (held.size() != 0 && held[0] != seen.splice_last[0]) held.delete(0);
        held.delete(0);
        groups++;
      end
    end
    $display("refill: %0d splices made while taking", groups);

    // Give everything back and count
    foreach (taken[i]) discard_now(taken[i], taken[i]);
    if (held.size() != 0) discard_now(held[0], held[held.size()-1]);
    step(8);
    count_cells("after refill");
  endtask

  // Splice queues filled to their depth and held there

  // One burst of splices from the chosen sources. Each source offers its
  // chains back to back. Chain writes own the link RAM's write port, so a
  // chain write in every cycle of the stall keeps the free list from taking
  // any splice, and later ones come in chain_percent of the cycles. Release
  // keeps at most two packets handed over, as dequeue does, so its third
  // request waits only once the first two are in the queue.
  task automatic splice_burst(string label, bit use_discard, bit use_release, bit use_pushout,
                              int stall, int chain_percent);
    int longest = (NumCells >= 64) ? 3 * int'(CellBytes) : int'(MinLenBytes);
    cell_t pair[$];
    cell_t chain_first[$];
    cell_t chain_last[$];
    int release_queues[$];
    bit pop_pending = 0;
    int pop_queue = 0;
    bit release_strobe = 0;
    cell_t release_first = '0;
    int waited = 0;

    // Chains to discard, victims to splice and packets to pop
    take_cells(2, pair);
    if (use_discard) begin
      for (int i = 0; i < SpliceChains; i++) begin
        cell_t chain[$];
        take_cells(int'(cells_of(len_t'(rng.range(int'(MinLenBytes), longest)))), chain);
        chain_first.push_back(chain[0]);
        chain_last.push_back(chain[chain.size()-1]);
      end
    end
    if (use_pushout) begin
      for (int i = 0; i < SpliceChains; i++) begin
        add_packet(i % NumQueues, len_t'(rng.range(int'(MinLenBytes), longest)));
      end
      step(4);
      for (int i = 0; i < SpliceChains; i++) begin
        int q = i % NumQueues;
        if (i >= NumQueues) step(4);
        unlink_now(q, queues.tail(q).first);
      end
      step(OutcomeLatency);
      if (victims.size() != SpliceChains)
        fail($sformatf("%s: %0d victims unlinked, expected %0d", label, victims.size(), SpliceChains
             ));
    end
    if (use_release) begin
      for (int i = 0; i < SpliceChains; i++) begin
        add_packet(i % NumQueues, len_t'(rng.range(int'(MinLenBytes), longest)));
        release_queues.push_back(i % NumQueues);
      end
      step(4);
    end

    foreach (hold_longest[s]) hold_longest[s] = 0;
    hold_all = 0;
    while (stall > 0 || chain_first.size() != 0 || victims.size() != 0 ||
           release_queues.size() != 0 || pop_pending || pop_checking || pop_expect.size() != 0 ||
           deq_list.size() != 0 || release_strobe) begin
      int handed;
      begin_cycle();
      handed = reading_set.size() + pop_expect.size() + int'(pop_checking) + int'(pop_pending);
      if (stall > 0 || rng.chance(chain_percent)) begin
        cells.chain_valid = 1'b1;
        cells.chain_cell  = pair[0];
        cells.chain_next  = pair[1];
      end
      if (chain_first.size() != 0) begin
        discard_splice.valid = 1'b1;
        discard_splice.first = chain_first[0];
        discard_splice.last  = chain_last[0];
      end
      if (release_strobe) begin
        pkt.released = 1'b1;
        pkt.released_first = release_first;
      end
      if (deq_list.size() != 0) begin
        release_splice.valid = 1'b1;
        release_splice.first = deq_list[0].first;
        release_splice.last  = deq_list[0].last;
      end
      if (!pop_pending && release_queues.size() != 0 && handed < 2) begin
        pop_pending = 1;
        pop_queue   = release_queues.pop_front();
      end
      if (pop_pending) begin
        drive_pop(pop_queue);
      end
      if (victims.size() != 0) begin
        pushout_splice.valid = 1'b1;
        pushout_splice.first = victims[0].first;
        pushout_splice.last  = victims[0].last;
      end
      end_cycle();

      if (stall > 0) stall--;
      release_strobe = 0;
      if (seen.splice[0]) begin
        void'(chain_first.pop_front());
        void'(chain_last.pop_front());
      end
      if (seen.splice[1]) begin
        release_strobe = 1;
        release_first  = deq_list[0].first;
        void'(deq_list.pop_front());
      end
      if (seen.splice[2]) void'(victims.pop_front());
      if (seen.pop) pop_pending = 0;
      if (++waited > 4000) begin
        fail($sformatf("%s: splices did not drain", label));
        break;
      end
    end
    step(4);
    discard_now(pair[0], pair[1]);
    step(8);
    $display("%s: longest holds %0d discard, %0d release, %0d pushout, %0d cycles all three",
             label, hold_longest[0], hold_longest[1], hold_longest[2], hold_all);
  endtask

  task automatic test_splice_fill();
    string names[3] = '{"discard", "release", "pushout"};

    // Each source alone against a full stall
    for (int s = 0; s < 3; s++) begin
      splice_burst($sformatf("%s splices", names[s]), s == 0, s == 1, s == 2, SpliceStall, 0);
      if (hold_longest[s] < MinSpliceHold)
        fail($sformatf(
             "%s splice queue held full for %0d cycles, expected %0d or more",
             names[s],
             hold_longest[s],
             MinSpliceHold
             ));
    end

    // All three at once
    splice_burst("all splices", 1, 1, 1, SpliceStall, 0);
    if (hold_all < MinSpliceHold)
      fail($sformatf(
           "all three splice queues full together for %0d cycles, expected %0d or more",
           hold_all,
           MinSpliceHold
           ));
    splice_burst("all splices, no stall", 1, 1, 1, 0, 0);
    if (hold_longest[0] + hold_longest[2] == 0)
      fail("three sources at once left every splice queue short of full");
    splice_burst("all splices, chain writes", 1, 1, 1, 0, 50);
    count_cells("splice fill");
  endtask

  task automatic test_reset_mid_traffic();
    agents_on = 1;
    set_rates(60, 80, 5, 40, 50, 20, 20, 70, 10, 1, 1, 10);
    step(1500);
    agents_on = 0;
    apply_reset(3);

    // Requests in the first cycle after reset
    begin_cycle();
    drive_pop(0);
    end_cycle();
    if (!seen.pop) fail("pop not taken in the first cycle after reset");
    unlink_now(0, '0);
    step(6);
    count_cells("after reset");
  endtask

  // Evictions back to a tail whose next field is still queued for writing

  // Each link behind a tail queues a write of the old tail's next field. We
  // evict the new packet and then the old tail while that write is still
  // queued, behind 0 to 3 links into other queues and after 0 to 3 idle
  // cycles, so the old tail is read in every position of the write queue.
  // Each case runs again with a pop of the head right behind the second
  // eviction, which reads the head while those writes drain.
  task automatic test_evict_behind_link();
    int q = 1 % NumQueues;
    int others[3];
    for (int i = 0; i < 3; i++) others[i] = (q + 1 + i) % NumQueues;

    for (int popping = 0; popping < 2; popping++) begin
      for (int ahead = 0; ahead < 4; ahead++) begin
        for (int gap = 0; gap < 4; gap++) begin
          cell_t tail_first;
          cell_t new_first;
          cell_t new_last;
          cell_t other_first[3];
          cell_t other_last [3];

          add_packet(q, len_t'(200));
          add_packet(q, len_t'(130));
          for (int i = 0; i < ahead; i++) begin
            add_packet(others[i], len_t'(64));
            make_packet(len_t'(64), other_first[i], other_last[i]);
          end
          make_packet(len_t'(64), new_first, new_last);
          step(8);
          tail_first = queues.tail(q).first;

          for (int i = 0; i < ahead; i++) begin
            link_now(others[i], other_first[i], other_last[i], len_t'(64));
          end
          link_now(q, new_first, new_last, len_t'(64));
          unlink_now(q, new_first);
          step(gap);
          unlink_now(q, tail_first);
          if (popping) pop_at_once(q, "pop behind an eviction behind a link");
          step(6);

          quiesce_reads("evict behind link");
          empty_queues();
        end
      end
    end
  endtask

  // Runs

  initial begin
    string mode;
    trace = $test$plusargs("trace");
    drive_idle();
    clear_model();
    agents_clear();
    for (int q = 0; q < NumQueues; q++) queue_class[q] = class_t'(q * NumClasses / NumQueues);
    seen = '{default: 0};
    seen.reset = 1;
    set_rates(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    apply_reset(4);

    // Eviction cases alone, for a short run
    if ($test$plusargs("evictions")) begin
      test_evict_behind_link();
      count_cells("evictions");
      report();
      check_pops_behind();
      if (errors == 0) $display("TEST PASSED after %0d cycles", cycle_count);
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    end

    test_link_pop_adjacent();
    test_unlink_races();
    test_forwarding();
    test_evict_behind_link();
    test_unlink_confirm();
    test_unlink_after_pop();
    test_pop_after_unlink();
    test_pop_hold_bound();
    test_unlink_priority();
    test_walk_guard();
    test_class_at_check();
    test_slack_back_to_back();
    count_cells("directed");
    test_free_refill();
    test_splice_fill();

    spec_rate = 30;
    set_rates(50, 80, 5, 40, 50, 30, 20, 70, 10, 1, 1, 10);
    guard_rate  = 10;
    follow_rate = 20;
    random_traffic("mixed", 12000);
    count_cells("mixed");

    set_rates(100, 100, 2, 60, 0, 50, 10, 100, 0, 0, 2, 5);
    follow_rate = 20;
    random_traffic("busy", 12000);
    count_cells("busy");

    set_rates(100, 100, 2, 1, 100, 1, 10, 100, 0, 1, 1, 0);
    random_traffic("backlog", 8000);
    count_cells("backlog");

    set_rates(90, 60, 20, 10, 100, 60, 40, 30, 40, 2, 3, 20);
    guard_rate = 10;
    follow_rate = 40;
    own_rate = 30;
    random_traffic("pushout heavy", 12000);
    count_cells("pushout heavy");

    // Unlinks no closer than pushout makes them, often of the queue of an offered pop
    set_rates(90, 80, 5, 40, 30, 70, 10, 90, 10, 1, 2, 5);
    guard_rate = 10;
    follow_rate = 60;
    own_rate = 60;
    unlink_pace = 1;
    random_traffic("pushout runs", 12000);
    count_cells("pushout runs");

    test_reset_mid_traffic();

    for (int q = 0; q < NumQueues; q++) queue_class[q] = class_t'(rng.below(NumClasses));
    set_rates(70, 90, 5, 50, 30, 40, 20, 80, 20, 1, 2, 10);
    guard_rate  = 10;
    follow_rate = 20;
    random_traffic("remapped", 12000);
    empty_queues();
    count_cells("final");

    report();
    check_pops_behind();
    if (errors == 0) $display("TEST PASSED after %0d cycles", cycle_count);
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  function automatic void report();
    $display("links %0d, pops %0d (refused %0d empty, %0d on slack), unlinks %0d (refused %0d)",
             count_links, count_pops, count_pops_empty, count_pops_slack, count_unlinks,
             count_unlinks_refused);
    $display("splices %0d discard, %0d release, %0d pushout; %0d link waits on hold",
             count_splices[0], count_splices[1], count_splices[2], count_held_waits);
    $display("splices waiting at a full queue %0d discard, %0d release, %0d pushout; all three %0d",
             count_splice_waits[0], count_splice_waits[1], count_splice_waits[2],
             count_all_splices_waiting);
    $display("peak %0d cells queued, %0d cycles with no free cell", peak_queued, count_buffer_full);
    $display("%0d unlinks not confirmed, %0d pops held back by the walk guard", count_unconfirmed,
             count_guarded_pops);
    $display(
        "%0d pops right behind an unlink of their queue, %0d behind an eviction, %0d of them at an emptied queue",
        count_pops_behind_unlink, count_pops_behind_eviction, count_pops_behind_last);
    $display(
        "%0d pops waited, longest %0d cycles outside the walk guard; %0d waits beside back-to-back unlinks not bounded",
        count_pop_waits, longest_pop_wait, count_pop_waits_close);
  endfunction

  function automatic void check_pops_behind();
    if (count_pops_behind_eviction == 0)
      fail("no pop was taken right behind an eviction from its queue");
  endfunction

  // A planted fault can fail a check in every cycle, so the run ends at the error limit
  always @(posedge clk) begin
    if (errors >= ErrorLimit) begin
      report();
      $display("TEST FAILED with %0d errors, the limit, after %0d cycles", errors, cycle_count);
      $fatal(1, "queue manager unit test stopped at the error limit");
    end
  end

endmodule
