// Transactions, reference model and scoreboard of the top-level testbench
package utm_tb_pkg;
  import utm_pkg::*;

  // Register map
  localparam int RegId = 'h000;
  localparam int RegStatus = 'h004;
  localparam int RegCommit = 'h008;
  localparam int RegError = 'h00C;
  localparam int RegIrqEnable = 'h010;
  localparam int RegHwmClear = 'h014;
  localparam int RegPortCtrl = 'h018;
  localparam int RegPortRate = 'h01C;
  localparam int RegPortBurst = 'h020;
  localparam int RegPause = 'h024;
  localparam int RegTotalOccupancy = 'h028;
  localparam int RegLengthErrors = 'h02C;
  localparam int RegClassMismatch = 'h030;
  localparam int RegClassBase = 'h100;
  localparam int RegClassStride = 'h20;
  localparam int RegClassMode = 'h00;
  localparam int RegClassReserve = 'h04;
  localparam int RegClassHeadroom = 'h08;
  localparam int RegClassXoff = 'h0C;
  localparam int RegClassQuantum = 'h10;
  localparam int RegClassRate = 'h14;
  localparam int RegClassBurst = 'h18;
  localparam int RegClassOccupancy = 'h1C;
  localparam int RegQueueBase = 'h200;
  localparam int RegCounterBase = 'h400;
  localparam int RegCounterStride = 'h20;
  localparam int IdValue = 'h55544D01;

  localparam int ErrorLosslessDrop = 0;
  localparam int ErrorCommitRefused = 1;
  localparam int ErrorLength = 2;

  // Model limits. CommitCheck is the fixed number of cycles that admission
  // spends on the buffer check of a COMMIT before it applies or refuses it.
  localparam int DecideMax = 64;
  localparam int LinkMax = 40;
  localparam int LinkIdle = 24;
  localparam int CommitCheck = 2;
  localparam int LinkHeld = NumQueues + 18 + CommitCheck;
  localparam int LinkHeldFurther = NumQueues + 9 + CommitCheck;
  localparam int LinkWindow = 16;
  localparam int LinkPerShort = 5;
  localparam int HeldSpacing = 3;
  localparam int HeldMax = 4;
  localparam int DecideSlack = 16;
  localparam int ReleaseLag = 3;

  // Earliest release of a packet that leaves: ReleaseCycles after the
  // acceptance of the beat ReleaseBeats before its last, counted across packets
  localparam int ReleaseBeats = 8;
  localparam int ReleaseCycles = 2;
  localparam int IdleMargin = 32;
  localparam int RunCycles = 160;
  localparam int MaxBranches = 64;
  localparam int MaxUncertain = 10;
  localparam int MaxRunWork = 4096;
  localparam int HistoryDepth = 65536;
  localparam longint Never = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int SignatureBytes = 8;
  localparam byte unsigned SignatureMark = 8'hA5;

  // Testbench time, advanced by the top at every rising edge
  longint cycle;
  bit debug;

  // Seen at the queue manager by the monitor of the storm test, for the cover
  // points and the test's notes only: refused pops, cycles in which a pop and
  // an eviction requested one queue, and those of them that lost the packet
  int unsigned refused_pops;
  int unsigned queue_meets;
  int unsigned pop_eviction_meets;

  // Failures
  int unsigned error_count;
  int unsigned error_limit = 20;

  function automatic void fail(string message);
    error_count++;
    $display("ERROR [%0d] %s", cycle, message);
  endfunction

  function automatic void note(string message);
    $display("NOTE  [%0d] %s", cycle, message);
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint min2(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic int cells_of_length(int length);
    return (length + CellBytes - 1) / CellBytes;
  endfunction

  function automatic int beats_of_length(int length);
    return (length + BeatBytes - 1) / BeatBytes;
  endfunction

  function automatic logic [15:0] keep_of_length(int length);
    int valid = length % BeatBytes;
    if (valid == 0) return 16'hFFFF;
    return 16'((32'd1 << valid) - 1);
  endfunction

  // Deterministic generator shared by both simulators
  class utm_random;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function int range(int low, int high);
      int unsigned span;
      if (high <= low) return low;
      span = unsigned'(high - low) + 1;
      return low + int'(next() % span);
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  typedef enum int {
    LenOk,
    LenShort,
    LenLong,
    LenLastEarly,
    LenLastLate,
    LenBadKeep
  } length_error_e;

  // One ingress packet and what the ports showed of it
  class utm_packet;
    int id;
    int queue;
    int tuser_class;
    int length;
    length_error_e error;
    int beats;
    byte unsigned data[];
    logic [15:0] last_keep;
    int epoch;
    int gap_before;

    // Ingress
    bit started;
    bit finished;
    bit aborted;
    longint t_first;
    longint t_last;
    longint first_beat;
    int link_extra;

    // Model
    bit decided;
    bit checked;
    int outcomes;
    bit admitted;
    int victim_count;
    int free_seen;
    int evictable_seen;
    longint decide_low;
    longint decide_high;

    // Egress
    bit seen;
    bit done;
    longint choose_low;
    longint t_present;
    longint t_out_last;
    int out_class;

    function new(int id, int queue, int tuser_class, int length, length_error_e error,
                 utm_random rng);
      int declared_beats;
      this.id = id;
      this.queue = queue;
      this.tuser_class = tuser_class;
      this.length = length;
      this.error = error;
      declared_beats = beats_of_length(length);
      case (error)
        LenLastEarly: beats = rng.range(1, declared_beats - 1);
        LenLastLate: beats = declared_beats + rng.range(1, 3);
        default: beats = declared_beats;
      endcase
      if (beats < 1) beats = 1;
      data = new[beats * BeatBytes];
      foreach (data[i]) data[i] = 8'(rng.next());

      // Signature so that the scoreboard can name every egress packet
      data[0] = 8'(id);
      data[1] = 8'(id >> 8);
      data[2] = 8'(id >> 16);
      data[3] = 8'(id >> 24);
      data[4] = SignatureMark;
      data[5] = 8'(queue);
      data[6] = 8'(length);
      data[7] = 8'(length >> 8);
      last_keep = (error == LenLastEarly || error == LenLastLate) ? 16'hFFFF :
          keep_of_length(length);
      if (error == LenBadKeep) begin
        logic [15:0] wrong;
        do wrong = 16'(rng.next()); while (wrong == last_keep);
        last_keep = wrong;
      end
      t_first = -1;
      t_last = -1;
      t_present = -1;
    endfunction

    function int cells();
      return cells_of_length(length);
    endfunction

    function bit length_valid();
      return length >= MinLenBytes && length <= MaxLenBytes;
    endfunction

    function string describe();
      return $sformatf("packet %0d (queue %0d, %0d bytes%s)", id, queue, length,
                       error == LenOk ? "" : $sformatf(", %s", error.name()));
    endfunction
  endclass

  typedef struct {
    bit strict;
    bit shaped;
    bit early;
    bit lossless;
    bit pushout;
    int alpha;
    int reserve;
    int headroom;
    int xoff;
    int xon;
    int quantum;
    int rate;
    int burst;
  } class_cfg_t;

  // Register-level configuration, as in the shadow or as in use
  class utm_config;
    class_cfg_t klass[NumClasses];
    int queue_class[NumQueues];
    int queue_quantum[NumQueues];
    bit port_shaped;
    int overhead;
    int lookahead;
    int port_rate;
    int port_burst;
    int irq_enable;

    // Reset values from the shared package, which follow the block size
    function new();
      port_sched_cfg_t port = reset_port_sched();
      for (int k = 0; k < NumClasses; k++) begin
        class_pool_cfg_t pool = reset_pool(k);
        class_sched_cfg_t sched = reset_class_sched(k);
        klass[k] = '{strict: sched.strict, shaped: sched.shaped, early: sched.port_early,
                     lossless: pool.lossless, pushout: pool.pushout, alpha: int'(pool.alpha),
                     reserve: int'(pool.reserve), headroom: int'(pool.headroom), xoff: int'(pool.xoff),
                     xon: int'(pool.xon), quantum: int'(sched.quantum), rate: int'(sched.rate),
                     burst: int'(sched.burst)};
      end
      for (int q = 0; q < NumQueues; q++) begin
        queue_class[q] = int'(reset_queue_class(q));
        queue_quantum[q] = ResetQuantum;
      end
      port_shaped = port.shaped;
      overhead = int'(port.overhead);
      lookahead = int'(port.lookahead);
      port_rate = int'(port.rate);
      port_burst = int'(port.burst);
      irq_enable = 0;
    endfunction

    function utm_config copy();
      utm_config c = new();
      c.klass = klass;
      c.queue_class = queue_class;
      c.queue_quantum = queue_quantum;
      c.port_shaped = port_shaped;
      c.overhead = overhead;
      c.lookahead = lookahead;
      c.port_rate = port_rate;
      c.port_burst = port_burst;
      c.irq_enable = irq_enable;
      return c;
    endfunction

    function int reserved_total();
      int sum = 0;
      for (int k = 0; k < NumClasses; k++)
        sum += klass[k].reserve + (klass[k].lossless ? klass[k].headroom : 0);
      return sum;
    endfunction

    function bit fits();
      return reserved_total() <= NumCells;
    endfunction

    function int promise(int k);
      return klass[k].lossless ? klass[k].reserve + klass[k].headroom : 0;
    endfunction

    // Whether admission's buffer check must pass for this shadow whatever the
    // counters, with these settings in use. Every lossless class of the shadow
    // is lossless now, promises no more, and keeps all its queues. The check
    // then needs no more than the room beside today's promises, which is never
    // negative between COMMITs.
    function bit keeps_promise_of(utm_config active);
      for (int k = 0; k < NumClasses; k++) begin
        if (!klass[k].lossless) continue;
        if (!active.klass[k].lossless || promise(k) > active.promise(k)) return 0;
        for (int q = 0; q < NumQueues; q++)
          if (active.queue_class[q] == k && queue_class[q] != k) return 0;
      end
      return 1;
    endfunction

    function bit same_ingress(utm_config other);
      for (int k = 0; k < NumClasses; k++) begin
        if (klass[k].lossless != other.klass[k].lossless || klass[k].pushout != other.klass[k].pushout ||
            klass[k].alpha != other.klass[k].alpha || klass[k].reserve != other.klass[k].reserve ||
            klass[k].headroom != other.klass[k].headroom || klass[k].xoff != other.klass[k].xoff ||
            klass[k].xon != other.klass[k].xon)
          return 0;
      end
      return queue_class == other.queue_class;
    endfunction

    function bit class_pushout(int k);
      return klass[k].pushout && !klass[k].lossless;
    endfunction

    function bit any_shaping();
      if (port_shaped) return 1;
      for (int k = 0; k < NumClasses; k++) if (klass[k].shaped) return 1;
      return 0;
    endfunction

    // Register words
    function int mode_word(int k);
      return (klass[k].strict ? 1 : 0) | (klass[k].shaped ? 2 : 0) | (klass[k].early ? 4 : 0) |
          (klass[k].lossless ? 'h10 : 0) | (klass[k].pushout ? 'h20 : 0) | ((klass[k].alpha & 15) << 8);
    endfunction

    function int xoff_word(int k);
      return (klass[k].xoff & 'hFFF) | ((klass[k].xon & 'hFFF) << 16);
    endfunction

    function int port_ctrl_word();
      return (port_shaped ? 1 : 0) | ((overhead & 'hFF) << 8) | ((lookahead & 'h1F) << 16);
    endfunction

    function int queue_word(int q);
      return (queue_class[q] & 7) | ((queue_quantum[q] & 'hFFFF) << 16);
    endfunction
  endclass

  localparam int StUndecided = 0;
  localparam int StAdmitted = 1;
  localparam int StDropped = 2;
  localparam int StEvicted = 3;
  localparam int StDiscarded = 4;

  localparam int StageWritten = 0;
  localparam int StageLinked = 1;
  localparam int StagePopped = 2;
  localparam int StageReleased = 3;

  localparam int DropNone = 0;
  localparam int DropLength = 1;
  localparam int DropLossless = 2;
  localparam int DropNoRoom = 3;
  localparam int DropThreshold = 4;
  localparam int DropTotal = 5;
  localparam int DropPromise = 6;

  // Ingress outcome of a COMMIT that passed the register-side check
  localparam int CommitApplied = 0;
  localparam int CommitRefused = 1;
  localparam int CommitPromiseRefused = 2;

  // Registers that are read while traffic runs
  typedef enum int {
    ReadEnqueue,
    ReadDrop,
    ReadPushout,
    ReadClass,
    ReadTotal
  } read_kind_e;

  // A read in traffic, requested by the model or by a test, and its result.
  // The access phase runs from cycle t to cycle t_end, and the marks were
  // last restarted by the access in cycles since to since_end.
  typedef struct {
    read_kind_e kind;
    int index;
    longint after;
    longint value;
    longint mark;
    longint t;
    longint t_end;
    longint since;
    longint since_end;
  } probe_t;

  // A change of the class occupancies whose cycle is known only within a
  // window: cells leave class minus and join class plus (-1 for neither)
  typedef struct {
    int minus;
    int plus;
    int cells;
    longint t_min;
    longint t_max;
  } occupancy_event_t;

  typedef struct {
    longint t;
    int delta;
  } change_t;

  // Class move of a packet by the walk of one map version
  typedef struct {
    int id;
    int from;
    int to;
    int version;
  } class_move_t;

  // An event of a packet whose cycle is known only within a window
  typedef struct {
    int id;
    int stage;
    longint t_min;
    longint t_max;
  } timed_event_t;

  // One outcome of an admission decision
  // DWRR deficits of the classes and queues, as the Scheduling rules keep them.
  // The specification gives no reset value, so we start every deficit at zero,
  // the lowest a member can hold without having sent, to keep the credit count
  // an upper bound.
  class utm_deficits;
    longint klass[NumClasses];
    longint queue[NumQueues];
    int credit_cycles;
    int worst_credit_cycles;
    int out_of_turn;

    function void clear();
      foreach (klass[k]) klass[k] = 0;
      foreach (queue[q]) queue[q] = 0;
    endfunction

    static function int credits_to_positive(longint deficit, int quantum);
      if (deficit > 0) return 0;
      return int'((-deficit) / quantum) + 1;
    endfunction

    // Credit the eligible members until the chosen ones may send, debit the
    // chosen packet, and return the credit cycles of the decision. Both levels
    // are credited in the same cycles, so the decision waits for the larger count.
    function int decide(int chosen_class, int chosen_queue, int length, const ref bit classes[NumClasses],
                        const ref bit queues[NumQueues], input utm_config cfg);
      int class_credits = 0;
      int queue_credits;
      int fewest = -1;
      int cycles;

      // Class level, unless a strict class is chosen
      if (!cfg.klass[chosen_class].strict) begin
        foreach (classes[k]) begin
          int needed;
          if (!classes[k] && k != chosen_class) continue;
          if (cfg.klass[k].strict) continue;
          needed = credits_to_positive(klass[k], cfg.klass[k].quantum);
          if (fewest < 0 || needed < fewest) fewest = needed;
        end
        class_credits = credits_to_positive(klass[chosen_class], cfg.klass[chosen_class].quantum);
        if (class_credits > fewest) out_of_turn++;
        if (class_credits > 0)
          foreach (classes[k])
            if ((classes[k] || k == chosen_class) && !cfg.klass[k].strict)
              klass[k] += longint'(class_credits) * cfg.klass[k].quantum;
        klass[chosen_class] -= length;
      end

      // Queue level within the chosen class
      queue_credits = credits_to_positive(queue[chosen_queue], cfg.queue_quantum[chosen_queue]);
      if (queue_credits > 0)
        foreach (queues[q])
          if (queues[q] || q == chosen_queue) queue[q] += longint'(queue_credits) * cfg.queue_quantum[q];
      queue[chosen_queue] -= length;

      cycles = (class_credits > queue_credits) ? class_credits : queue_credits;
      credit_cycles += cycles;
      if (cycles > worst_credit_cycles) worst_credit_cycles = cycles;
      return cycles;
    endfunction
  endclass

  class utm_outcome;
    bit admit;
    int reason;
    int klass;
    int version;
    int in_use;
    bit refusals[$];
    int victims[$];
    bit seen_all[$];

    function bit same(utm_outcome other);
      return admit == other.admit && reason == other.reason && klass == other.klass &&
          version == other.version && in_use == other.in_use && refusals == other.refusals &&
          victims == other.victims;
    endfunction

    function string describe();
      string text = admit ? "admit" : $sformatf("drop (reason %0d)", reason);
      if (victims.size() > 0) begin
        text = {text, " evicting"};
        foreach (victims[i]) text = {text, $sformatf(" %0d", victims[i])};
      end
      return text;
    endfunction
  endclass

  // Model state of one way the design may have gone
  class utm_state;
    int status[];
    int stage[];
    int charged[];
    int first_class[];
    int evicted_by[];
    int evicted_late[int];
    class_move_t moves[$];
    int occupancy[NumClasses];
    int inflight[NumClasses];
    int queue_list[NumQueues][$];
    int victim_last[NumClasses];
    int run_length[int];
    longint run_from[$];
    longint run_to[$];
    int merged_runs = -1;

    // Last COMMIT reached, the one whose ingress settings are in use, and
    // those refused by admission's buffer check
    int version;
    int in_use;
    int refused[$];
    longint enqueued[NumQueues];
    longint dropped[NumQueues];
    longint pushed[NumQueues];
    longint length_errors_min;
    longint length_errors_max;
    longint mismatch_min;
    longint mismatch_max;
    bit lossless_drop;
    bit commit_refused;
    bit length_error_min;
    bit length_error_max;
    int peak[NumClasses];
    int peak_total;
    string reason;

    function new();
      for (int k = 0; k < NumClasses; k++) begin
        occupancy[k] = 0;
        inflight[k] = 0;
        victim_last[k] = NumQueues - 1;
        peak[k] = 0;
      end
      for (int q = 0; q < NumQueues; q++) begin
        enqueued[q] = 0;
        dropped[q] = 0;
        pushed[q] = 0;
      end
      version = 0;
      in_use = 0;
    endfunction

    function void grow(int count);
      if (count > status.size()) begin
        int size = count + 1024;
        status = new[size](status);
        stage = new[size](stage);
        charged = new[size](charged);
        first_class = new[size](first_class);
        evicted_by = new[size](evicted_by);
      end
    endfunction

    function utm_state copy();
      utm_state c = new();
      c.status = status;
      c.stage = stage;
      c.charged = charged;
      c.first_class = first_class;
      c.evicted_by = evicted_by;
      c.evicted_late = evicted_late;
      c.moves = moves;
      c.occupancy = occupancy;
      c.inflight = inflight;
      c.queue_list = queue_list;
      c.victim_last = victim_last;
      c.run_length = run_length;
      c.version = version;
      c.in_use = in_use;
      c.refused = refused;
      c.enqueued = enqueued;
      c.dropped = dropped;
      c.pushed = pushed;
      c.length_errors_min = length_errors_min;
      c.length_errors_max = length_errors_max;
      c.mismatch_min = mismatch_min;
      c.mismatch_max = mismatch_max;
      c.lossless_drop = lossless_drop;
      c.commit_refused = commit_refused;
      c.length_error_min = length_error_min;
      c.length_error_max = length_error_max;
      c.peak = peak;
      c.peak_total = peak_total;
      return c;
    endfunction

    function int total();
      int sum = 0;
      for (int k = 0; k < NumClasses; k++) sum += occupancy[k];
      return sum;
    endfunction

    function bit was_refused(int v);
      foreach (refused[i]) if (refused[i] == v) return 1;
      return 0;
    endfunction

    function void remove_from_queue(int q, int id);
      for (int i = 0; i < queue_list[q].size(); i++) begin
        if (queue_list[q][i] == id) begin
          queue_list[q].delete(i);
          return;
        end
      end
    endfunction

    // Two branches that differ only in which arrival of a storm took which
    // victim, or in when a run ended, decide every later packet alike
    function bit same_future(utm_state other);
      if (version != other.version || in_use != other.in_use || refused != other.refused ||
          occupancy != other.occupancy || inflight != other.inflight ||
          victim_last != other.victim_last || enqueued != other.enqueued || dropped != other.dropped ||
          pushed != other.pushed || lossless_drop != other.lossless_drop ||
          commit_refused != other.commit_refused || length_error_min != other.length_error_min ||
          length_error_max != other.length_error_max || length_errors_min != other.length_errors_min ||
          length_errors_max != other.length_errors_max || mismatch_min != other.mismatch_min ||
          mismatch_max != other.mismatch_max || moves.size() != other.moves.size())
        return 0;
      foreach (moves[i])
        if (moves[i].id != other.moves[i].id || moves[i].from != other.moves[i].from ||
            moves[i].to != other.moves[i].to || moves[i].version != other.moves[i].version)
          return 0;
      for (int q = 0; q < NumQueues; q++) if (queue_list[q] != other.queue_list[q]) return 0;
      return status == other.status && stage == other.stage && charged == other.charged &&
          first_class == other.first_class;
    endfunction

    function void note_peak();
      int sum = 0;
      for (int k = 0; k < NumClasses; k++) begin
        if (occupancy[k] > peak[k]) peak[k] = occupancy[k];
        sum += occupancy[k];
      end
      if (sum > peak_total) peak_total = sum;
    endfunction
  endclass

  // A branch that has passed one or more COMMITs, with their verdicts
  class utm_entry;
    utm_state state;
    bit refusals[$];
  endclass

  // Scratch state of one scenario of one decision
  class utm_trial;
    int occupancy[NumClasses];
    int inflight[NumClasses];
    int victim_last[NumClasses];
    bit linked[int];
    bit popped[int];
    bit evicted[int];
    int victims[$];
    string victim_key;
    int next_run_pop;
    int slack;

    function utm_trial copy();
      utm_trial c = new();
      c.occupancy = occupancy;
      c.inflight = inflight;
      c.victim_last = victim_last;
      c.linked = linked;
      c.popped = popped;
      c.evicted = evicted;
      c.victims = victims;
      c.victim_key = victim_key;
      c.next_run_pop = next_run_pop;
      c.slack = slack;
      return c;
    endfunction

    // Within one decision the victims in order and the pops of the run taken
    // so far fix every other field, whatever order the two came in
    function string key();
      return $sformatf("%0d/%s", next_run_pop, victim_key);
    endfunction
  endclass

  // Admission results by class mode, one value per reachable pair
  typedef enum int {
    LosslessAdmit,
    LosslessDrop,
    PushoutAdmit,
    PushoutEvict,
    PushoutNoRoom,
    LossyAdmit,
    LossyDrop,
    LengthDrop,
    LossyPromiseDrop
  } admission_e;

  typedef enum int {
    HeldFirstBeat,
    HeldInsideBeat,
    HeldLastBeat
  } held_beat_e;

  typedef enum int {
    RaceRefusedPop,
    RacePopEviction
  } queue_race_e;

  // Functional cover points, sampled by the model and the bus models
  class utm_coverage;

    // Pairs that cannot happen (a lossless class evicting, say) have no
    // value here, because a plain cross would leave them as holes
    covergroup admission_cg with function sample(int result, bit negative_free);
      result_cp: coverpoint result {
        bins lossless_admit = {LosslessAdmit};
        bins lossless_drop = {LosslessDrop};
        bins pushout_admit = {PushoutAdmit};
        bins pushout_evict = {PushoutEvict};
        bins pushout_no_room = {PushoutNoRoom};
        bins lossy_admit = {LossyAdmit};
        bins lossy_drop = {LossyDrop};
        bins length_drop = {LengthDrop};
        bins lossy_promise_drop = {LossyPromiseDrop};
      }
      free_cp: coverpoint negative_free {bins negative_free = {1};}
    endgroup

    covergroup victim_cg with function sample(int klass, int run_length);
      class_cp: coverpoint klass {
        bins victim_class_0 = {0};
        bins victim_class_1 = {1};
        bins victim_class_2 = {2};
        bins victim_class_3 = {3};
        bins victim_class_4 = {4};
      }
      run_cp: coverpoint run_length {
        bins one_victim = {1};
        bins few_victims = {[2 : 8]};
        bins many_victims = {[9 : NumCells]};
      }
    endgroup

    covergroup pushout_egress_cg with function sample(bit release_open, bit pop_open);
      release_cp: coverpoint release_open {bins run_meets_release = {1};}
      pop_cp: coverpoint pop_open {bins run_meets_pop = {1};}
    endgroup

    covergroup queue_race_cg with function sample(int race);
      race_cp: coverpoint race {
        bins refused_pop = {RaceRefusedPop};
        bins pop_eviction_meet = {RacePopEviction};
      }
    endgroup

    covergroup pause_tx_cg with function sample(bit level);
      edge_cp: coverpoint level {
        bins xon = {0};
        bins xoff = {1};
      }
    endgroup

    covergroup pause_rx_cg with function sample(int masked_class);
      masked_cp: coverpoint masked_class {
        bins audio_masked = {7};
        bins other_masked = {[0 : 6]};
      }
    endgroup

    covergroup length_error_cg with function sample(int kind);
      kind_cp: coverpoint kind {
        bins short_length = {LenShort};
        bins long_length = {LenLong};
        bins last_early = {LenLastEarly};
        bins last_late = {LenLastLate};
        bins bad_keep = {LenBadKeep};
      }
    endgroup

    covergroup map_walk_cg with function sample(bit moved_cells, bit traffic, bit xoff);
      moved_cp: coverpoint moved_cells {bins linked_cells_moved = {1};}
      traffic_cp: coverpoint traffic {bins walk_under_traffic = {1};}
      xoff_cp: coverpoint xoff {bins walk_during_xoff = {1};}
    endgroup

    covergroup commit_cg with function sample(int outcome);
      refused_cp: coverpoint outcome {
        bins commit_applied = {CommitApplied};
        bins commit_refused = {CommitRefused};
        bins commit_promise_refused = {CommitPromiseRefused};
      }
    endgroup

    covergroup size_cg with function sample(int length);
      length_cp: coverpoint length {
        bins shortest_packet = {MinLenBytes};
        bins longest_packet = {MaxLenBytes};
      }
    endgroup

    covergroup backpressure_cg with function sample(int where);
      where_cp: coverpoint where {
        bins held_first = {HeldFirstBeat};
        bins held_inside = {HeldInsideBeat};
        bins held_last = {HeldLastBeat};
      }
    endgroup

    covergroup reset_cg with function sample(bit ingress_busy, bit egress_busy);
      ingress_cp: coverpoint ingress_busy {bins reset_in_ingress_packet = {1};}
      egress_cp: coverpoint egress_busy {bins reset_in_egress_packet = {1};}
    endgroup

    function new();
      admission_cg = new();
      victim_cg = new();
      pushout_egress_cg = new();
      pause_tx_cg = new();
      pause_rx_cg = new();
      length_error_cg = new();
      map_walk_cg = new();
      commit_cg = new();
      size_cg = new();
      queue_race_cg = new();
      backpressure_cg = new();
      reset_cg = new();
    endfunction
  endclass

  // Admission, pushout, queues and counters from the specification, followed
  // through every outcome that the timing windows allow
  class utm_model;
    utm_packet packets[$];
    int pending[$];
    int egress_pending[$];
    timed_event_t events[$];
    utm_state branches[$];
    int epoch;
    longint epoch_start;
    bit lost;

    // Configuration in use, with the window in which a commit lands. A COMMIT
    // may be refused by admission's buffer check, which the ports show only in
    // ERROR, so each version keeps the verdict a read of ERROR gave (-1 unread).
    // The egress settings of a COMMIT wait for the same verdict, and until it
    // is known those before it may still be in use.
    utm_config ingress[$];
    longint ingress_from[$];
    longint ingress_until[$];
    int verdict_seen[$];
    utm_config egress_prior[$];
    utm_config egress;
    longint egress_from;
    longint egress_until;
    int egress_version;
    longint refused_cleared;

    // Entry of the COMMITs that a decision's outcomes carry
    int stamp_in_use;
    bit stamp_refusals[$];
    int commit_version;
    bit version_sure[$];
    string verdict_failure;

    // Port histories
    longint in_beat_time[4096];
    longint in_beats;
    longint out_beat_time[4096];
    longint out_beats;
    longint chosen_beats;
    bit line_busy;
    longint line_idle_since;
    utm_packet egress_current;
    longint release_index;
    bit pause_rx_history[NumClasses][HistoryDepth];
    bit pause_tx_history[NumClasses][HistoryDepth];
    longint flush_until;
    longint last_run_end;

    // Reads in traffic: those the model asks for to settle open outcomes, and
    // the results of every read waiting until the events around it are known
    probe_t probe_requests[$];
    probe_t probe_results[$];
    int probes;
    int exact_reads;
    int reads_by_kind[read_kind_e];
    int epoch_packets[$];
    int queue_packets[NumQueues][$];
    longint marks_from;
    longint marks_from_end;

    // Statistics and cover points
    int decisions;
    int ambiguous;
    int forks;
    int merged;
    int most_branches;
    int worst_run_work;
    int covers[string];
    utm_coverage cov;
    longint class_bytes[NumClasses];
    longint queue_bytes[NumQueues];
    longint class_packets[NumClasses];
    longint worst_latency[NumClasses];
    bit measure;
    utm_deficits deficits;

    function new();
      utm_config reset_config = new();
      cov = new();
      deficits = new();
      ingress.push_back(reset_config);
      ingress_from.push_back(0);
      ingress_until.push_back(0);
      verdict_seen.push_back(CommitApplied);
      version_sure.push_back(1);
      egress = reset_config.copy();
      egress_from = 0;
      egress_until = 0;
      egress_version = -1;
      refused_cleared = -1;
      start_epoch(0);
    endfunction

    function void hit(string name);
      if (covers.exists(name)) covers[name]++;
      else covers[name] = 1;
    endfunction

    function int covered(string name);
      return covers.exists(name) ? covers[name] : 0;
    endfunction

    function void start_epoch(longint t);
      utm_state fresh = new();
      fresh.grow(packets.size());
      branches.delete();
      branches.push_back(fresh);
      pending.delete();
      egress_pending.delete();
      events.delete();
      probe_requests.delete();
      if (probe_results.size() > 0)
        fail($sformatf("%0d reads in traffic were still open at the reset", probe_results.size()));
      probe_results.delete();
      epoch_packets.delete();
      foreach (queue_packets[q]) queue_packets[q].delete();
      marks_from = t;
      marks_from_end = t;
      epoch++;
      epoch_start = t;
      chosen_beats = 0;
      out_beats = 0;
      line_busy = 0;
      line_idle_since = t;
      egress_current = null;
      release_index = -1;
      flush_until = -1;
      last_run_end = -1;
    endfunction

    // Settings of the last COMMIT not known to be refused
    function utm_config ingress_config();
      for (int v = ingress.size() - 1; v > 0; v--) if (verdict_of(v) != CommitRefused) return ingress[v];
      return ingress[0];
    endfunction

    function utm_config config_of(utm_state st);
      return ingress[st.in_use];
    endfunction

    // Packets
    function utm_packet create(int queue, int tuser_class, int length, length_error_e error,
                               utm_random rng);
      utm_packet p = new(packets.size(), queue, tuser_class, length, error, rng);
      packets.push_back(p);
      foreach (branches[i]) branches[i].grow(packets.size());
      return p;
    endfunction

    // Reset of the design: every queue, counter and setting is cleared
    function void design_reset(longint t);
      flush(t);
      deficits.clear();
      foreach (packets[i]) begin
        if (packets[i].epoch == epoch && packets[i].started && !packets[i].done)
          packets[i].aborted = 1;
      end
      begin
        utm_config reset_config = new();
        ingress.delete();
        ingress_from.delete();
        ingress_until.delete();
        verdict_seen.delete();
        ingress.push_back(reset_config);
        ingress_from.push_back(t);
        ingress_until.push_back(t);
        verdict_seen.push_back(CommitApplied);
        version_sure.delete();
        version_sure.push_back(1);
        egress = reset_config.copy();
        egress_prior.delete();
        egress_from = t;
        egress_until = t;
        egress_version = -1;
      end
      lost = 0;
      start_epoch(t);
    endfunction

    // Configuration commits, from the write of COMMIT to PENDING seen low. A
    // COMMIT that leaves the ingress settings as they are in every branch adds
    // no version, and commit_version is then -1.
    function void commit_ingress(utm_config next, longint t_write, longint t_done);
      int latest = ingress.size() - 1;
      commit_version = -1;
      if (next.same_ingress(ingress[latest]) &&
          (version_sure[latest] || verdict_of(latest) == CommitApplied))
        return;
      version_sure.push_back(commit_sure(next));
      ingress.push_back(next.copy());
      ingress_from.push_back(t_write);
      ingress_until.push_back(t_done);
      verdict_seen.push_back(-1);
      commit_version = ingress.size() - 1;
    endfunction

    // The egress settings wait for the verdict on COMMIT version, or for
    // none when version is -1
    function void commit_egress(utm_config next, longint t_write, longint t_done, int version = -1);
      egress_prior.push_back(egress);
      egress = next.copy();
      egress_from = t_write;
      egress_until = t_done;
      egress_version = version;
    endfunction

    function void commit_done(longint t);
      if (ingress_until[ingress_until.size()-1] == Never) ingress_until[ingress_until.size()-1] = t;
      if (egress_until == Never) egress_until = t;
    endfunction

    // The egress settings of a refused COMMIT never come into use, and earlier
    // settings stop mattering once no choice can predate the COMMIT
    function void retire_egress();
      if (egress_version >= 0) begin
        int verdict = (verdict_seen[egress_version] >= 0) ? verdict_seen[egress_version] :
            verdict_of(egress_version);
        if (verdict == CommitRefused && egress_prior.size() > 0) egress = egress_prior[$];
        if (verdict >= 0) egress_version = -1;
      end
      if (egress_version < 0 && egress_until != Never && cycle > egress_until + 64) egress_prior.delete();
    endfunction

    function void commit_refused();
      foreach (branches[b]) branches[b].commit_refused = 1;
    endfunction

    // Verdict on COMMIT v that every branch took, or -1
    function int verdict_of(int v);
      int verdict = -1;
      foreach (branches[b]) begin
        int mine;
        if (branches[b].version < v) return -1;
        mine = branches[b].was_refused(v) ? CommitRefused : CommitApplied;
        if (b > 0 && mine != verdict) return -1;
        verdict = mine;
      end
      return verdict;
    endfunction

    // Whether admission's buffer check must pass whatever the counters, for
    // every setting that a branch may have in use when it comes
    function bit commit_sure(utm_config next);
      foreach (branches[b]) begin
        if (!next.keeps_promise_of(config_of(branches[b]))) return 0;
        for (int v = branches[b].version + 1; v < ingress.size(); v++)
          if (!next.keeps_promise_of(ingress[v])) return 0;
      end
      return 1;
    endfunction

    // ERROR.COMMIT_REFUSED tells the verdict on COMMIT v when no branch holds
    // the bit from anything else
    function bit verdict_readable(int v);
      foreach (branches[b]) begin
        utm_state st = branches[b];
        if (st.commit_refused && !(st.version >= v && st.was_refused(v))) return 0;
      end
      return 1;
    endfunction

    // Verdict read from ERROR. Branches that took the other one are dropped,
    // and those still to reach COMMIT v may take only this one.
    function void observe_verdict(int v, bit refused);
      utm_state alive[$];
      string reason;
      verdict_seen[v] = refused ? CommitRefused : CommitApplied;
      foreach (branches[b]) begin
        utm_state st = branches[b];
        if (st.version >= v && st.was_refused(v) != refused) begin
          st.reason = $sformatf("COMMIT %0d was %s, but ERROR.COMMIT_REFUSED reads %0d after it", v,
                                refused ? "applied" : "refused", refused);
          reason = st.reason;
        end else alive.push_back(st);
      end
      if (alive.size() == 0) report_divergence(reason);
      else branches = alive;
    endfunction

    // Admission's buffer check of COMMIT v on the counters of a branch. Every
    // admitted packet is linked by then, and a lossless class of the shadow
    // from which the shadow map moves a queue with a linked packet counts with
    // its in-flight cells only.
    function bit buffer_check(utm_state st, int v);
      utm_config active = config_of(st);
      utm_config next = ingress[v];
      int unlinked[NumClasses];
      int need = st.total();
      foreach (unlinked[k]) unlinked[k] = 0;
      for (int q = 0; q < NumQueues; q++)
        for (int i = 0; i < st.queue_list[q].size(); i++) begin
          int id = st.queue_list[q][i];
          if (st.status[id] == StAdmitted && st.stage[id] < StageLinked)
            unlinked[st.charged[id]] += packets[id].cells();
        end
      for (int k = 0; k < NumClasses; k++) begin
        int base = st.occupancy[k];
        if (!next.klass[k].lossless) continue;
        for (int q = 0; q < NumQueues; q++) begin
          if (active.queue_class[q] != k || next.queue_class[q] == k) continue;
          for (int i = 0; i < st.queue_list[q].size(); i++)
            if (st.status[st.queue_list[q][i]] == StAdmitted) base = st.inflight[k] - unlinked[k];
        end
        need += max2(0, next.promise(k) - base);
      end
      return need <= int'(NumCells);
    endfunction

    // Verdicts that the check of COMMIT v may give on a branch, as a mask of
    // 1 << CommitApplied and 1 << CommitRefused. Pops and releases only lower
    // the need, so the check passes for sure when it passes without those whose
    // window reaches the COMMIT's, and fails for sure when it fails with all
    // of them. Events that the branch already holds as definite are not taken
    // back, so a check that came before them is judged on the lower need.
    function int possible_verdicts(utm_state st, int v, longint last);
      utm_state most;
      utm_state fewest;
      int mask = 0;
      if (version_sure[v]) mask = 1 << CommitApplied;
      else begin
        if (ingress_until[v] != Never) last = min2(last, ingress_until[v]);
        most = st.copy();
        foreach (events[i])
          if (events[i].stage >= StagePopped && definite(events[i], ingress_from[v]))
            apply_stage(most, events[i].id, events[i].stage);
        fewest = most.copy();
        foreach (events[i])
          if (events[i].stage >= StagePopped && events[i].t_min <= last)
            apply_stage(fewest, events[i].id, events[i].stage);
        if (buffer_check(fewest, v)) mask |= 1 << CommitApplied;
        if (!buffer_check(most, v)) mask |= 1 << CommitRefused;
      end
      if (verdict_seen[v] >= 0) mask &= 1 << verdict_seen[v];
      return mask;
    endfunction

    // A branch passes COMMIT v. A refused COMMIT keeps every setting and sets
    // ERROR.COMMIT_REFUSED, unless a clear of the bit came after the COMMIT ended.
    function void enter_version(utm_state st, int v, bit refuse, bit record);
      if (!refuse) switch_version(st, v);
      else begin
        st.refused.push_back(v);
        st.version = v;
        if (ingress_until[v] == Never || refused_cleared <= ingress_until[v]) st.commit_refused = 1;
      end
      if (record) cov.commit_cg.sample(refuse ? CommitPromiseRefused : CommitApplied);
    endfunction

    // Every way a branch can reach COMMIT v by cycle last: one state for each
    // verdict that the checks of the COMMITs on the way allow
    function void entry_paths(utm_state st, int v, longint last, bit record, ref utm_entry entries[$]);
      utm_entry first = new();
      first.state = st;
      entries.delete();
      entries.push_back(first);
      for (int u = st.version + 1; u <= v; u++) begin
        utm_entry reached[$];
        foreach (entries[i]) begin
          int mask = possible_verdicts(entries[i].state, u, last);
          if (mask == 0)
            entries[i].state.reason = $sformatf(
                "the model allows no verdict on COMMIT %0d that ERROR.COMMIT_REFUSED shows", u);
          for (int verdict = CommitApplied; verdict <= CommitRefused; verdict++) begin
            utm_entry e;
            if (!mask[verdict]) continue;
            e = new();
            e.state = entries[i].state.copy();
            e.refusals = entries[i].refusals;
            e.refusals.push_back(verdict == CommitRefused);
            enter_version(e.state, u, verdict == CommitRefused, record);
            reached.push_back(e);
          end
        end
        if (reached.size() == 0) verdict_failure = entries[0].state.reason;
        entries = reached;
      end
    endfunction

    // The same steps taken by an outcome that a decision chose
    function void replay_entry(utm_state st, utm_outcome o);
      int first = st.version + 1;
      for (int v = first; v <= o.version; v++) enter_version(st, v, o.refusals[v-first], 1);
    endfunction

    // Branches still on an old COMMIT once no pending decision can come before its walk
    function void settle_versions();
      int latest = ingress.size() - 1;
      longint next_low = cycle;
      utm_state kept[$];
      bit moved = 0;
      if (latest == 0 || ingress_until[latest] == Never) return;
      if (pending.size() > 0) next_low = packets[pending[0]].t_first;
      if (ingress_until[latest] + 2 >= next_low) return;
      foreach (branches[b]) begin
        utm_entry entries[$];
        if (branches[b].version >= latest) begin
          kept.push_back(branches[b]);
          continue;
        end
        moved = 1;
        entry_paths(branches[b], latest, ingress_until[latest], 1, entries);
        foreach (entries[i]) kept.push_back(entries[i].state);
      end
      if (!moved) return;
      if (kept.size() == 0) begin
        report_divergence(verdict_failure);
        return;
      end
      branches = kept;
      if (branches.size() > 1) merge_branches();
      if (branches.size() > most_branches) most_branches = branches.size();
    endfunction

    function bit egress_settled(longint t0, longint t1);
      if (egress_version >= 0) return t1 < egress_from;
      return t0 > egress_until || t1 < egress_from;
    endfunction

    function int lookahead_bound();
      int bound = egress.lookahead;
      foreach (egress_prior[i]) if (egress_prior[i].lookahead > bound) bound = egress_prior[i].lookahead;
      return bound;
    endfunction

    // Ingress observations
    function void ingress_beat(longint t);
      in_beat_time[in_beats%4096] = t;
      in_beats++;
    endfunction

    function void ingress_first(utm_packet p, longint t);
      p.started = 1;
      p.t_first = t;
      p.first_beat = in_beats - 1;
      p.epoch = epoch;
      p.link_extra = short_ahead(p);
      pending.push_back(p.id);
      epoch_packets.push_back(p.id);
      queue_packets[p.queue].push_back(p.id);
    endfunction

    function void ingress_last(utm_packet p, longint t);
      timed_event_t link;
      p.finished = 1;
      p.t_last = t;
      if (p.error == LenOk) begin
        link.id = p.id;
        link.stage = StageLinked;
        link.t_min = t + 1;
        link.t_max = p.decided ? link_deadline(p) : t + LinkMax + p.link_extra;
        events.push_back(link);
      end
    endfunction

    // Cycles that the Link row adds for packets of fewer than four beats, or
    // discarded for a length error, among the 16 that reached admission just before
    function int short_ahead(utm_packet p);
      int counted = 0;
      int extra = 0;
      for (int i = epoch_packets.size() - 1; i >= 0 && counted < LinkWindow; i--) begin
        utm_packet x = packets[epoch_packets[i]];
        if (!x.length_valid()) continue;
        counted++;
        if (x.beats < 4 || x.error != LenOk) extra += LinkPerShort;
      end
      return extra;
    endfunction

    // Egress observations
    function longint next_choice_low();
      longint target = chosen_beats - lookahead_bound();
      if (target <= 0) return epoch_start;
      if (out_beats >= target) return out_beat_time[(target-1)%4096];
      return Never;
    endfunction

    function longint horizon();
      longint low;
      longint h;
      if (flush_until >= 0) return flush_until;
      low = next_choice_low();
      h = (low > cycle) ? cycle : low - 1;
      if (!line_busy && cycle >= line_idle_since + IdleMargin) h = max2(h, cycle - IdleMargin);
      return h;
    endfunction

    function utm_packet identify(logic [127:0] beat, logic [8:0] user);
      int id = int'(beat[31:0]);
      if (beat[39:32] != SignatureMark || id < 0 || id >= packets.size()) begin
        fail($sformatf("egress packet on queue %0d carries no known signature (first bytes %h)",
                       user[5:0], beat[63:0]));
        return null;
      end
      return packets[id];
    endfunction

    function void egress_present(utm_packet p, longint t, int out_class);
      timed_event_t pop;
      timed_event_t freeing;
      if (p.seen) begin
        fail($sformatf("%s leaves a second time", p.describe()));
        return;
      end
      if (p.epoch != epoch || p.aborted) begin
        fail($sformatf("%s was lost in a reset but leaves afterwards", p.describe()));
        return;
      end
      if (!p.finished) begin
        fail($sformatf("%s leaves before its last beat arrived", p.describe()));
        return;
      end
      p.seen = 1;
      p.t_present = t;
      p.out_class = out_class;
      sample_masking(t, out_class);
      p.choose_low = max2(next_choice_low(), p.t_last + 1);
      if (p.choose_low > t) p.choose_low = t;
      chosen_beats += beats_of_length(p.length);
      line_busy = 1;
      foreach (events[i]) begin
        if (events[i].id == p.id && events[i].stage == StageLinked && events[i].t_max > t)
          events[i].t_max = t;
      end
      pop.id = p.id;
      pop.stage = StagePopped;
      pop.t_min = p.choose_low;
      pop.t_max = t;
      events.push_back(pop);
      // A release waits for the beat ReleaseBeats before the packet's last.
      // Until that beat is accepted the release lies past every decision
      // the model can take, so its window opens at the beat.
      egress_current = p;
      release_index = out_beats + beats_of_length(p.length) - 1 - ReleaseBeats;
      freeing.id = p.id;
      freeing.stage = StageReleased;
      freeing.t_min = p.choose_low + 1;
      if (release_index >= out_beats) freeing.t_min = Never;
      else if (release_index >= 0 && out_beats - release_index <= 4096)
        freeing.t_min = max2(freeing.t_min, out_beat_time[release_index%4096] + ReleaseCycles);
      freeing.t_max = Never;
      events.push_back(freeing);
      egress_pending.push_back(p.id);
    endfunction

    function void release_from(utm_packet p, longint t);
      foreach (events[i])
        if (events[i].id == p.id && events[i].stage == StageReleased)
          events[i].t_min = max2(p.choose_low + 1, t + ReleaseCycles);
    endfunction

    // A class masked by pause_rx while it holds a linked packet that another
    // class passes. The pause of the cycle before is used, because this cycle's
    // entry may not be recorded yet.
    function void sample_masking(longint t, int out_class);
      utm_state st = branches[0];
      utm_config cfg = ingress_config();
      for (int q = 0; q < NumQueues; q++) begin
        int k = cfg.queue_class[q];
        if (k == out_class || !pause_rx_history[k][(t-1)%HistoryDepth]) continue;
        for (int i = 0; i < st.queue_list[q].size(); i++) begin
          utm_packet x = packets[st.queue_list[q][i]];
          if (st.status[x.id] == StAdmitted && !x.seen && x.finished && x.t_last + LinkMax + x.link_extra < t) begin
            cov.pause_rx_cg.sample(k);
            break;
          end
        end
      end
    endfunction

    function void egress_beat(longint t);
      out_beat_time[out_beats%4096] = t;
      out_beats++;
      if (egress_current != null && out_beats - 1 == release_index) release_from(egress_current, t);
      if (out_beats >= chosen_beats) begin
        line_busy = 0;
        line_idle_since = t;
      end
    endfunction

    function void egress_last(utm_packet p, longint t);
      p.t_out_last = t;
      p.done = 1;
      foreach (events[i]) begin
        if (events[i].id == p.id && events[i].stage == StageReleased) events[i].t_max = t + 2;
      end
    endfunction

    // Pause histories
    function void record_pause(longint t, logic [7:0] rx, logic [7:0] tx);
      for (int k = 0; k < NumClasses; k++) begin
        pause_rx_history[k][t%HistoryDepth] = rx[k];
        pause_tx_history[k][t%HistoryDepth] = tx[k];
      end
    endfunction

    function bit paused_throughout(int k, longint t0, longint t1);
      if (t0 < 0) t0 = 0;
      if (t1 - t0 >= HistoryDepth) t0 = t1 - HistoryDepth + 1;
      for (longint t = t0; t <= t1; t++) if (!pause_rx_history[k][t%HistoryDepth]) return 0;
      return 1;
    endfunction

    function bit unpaused_throughout(int k, longint t0, longint t1);
      if (t0 < 0) t0 = 0;
      if (t1 - t0 >= HistoryDepth) t0 = t1 - HistoryDepth + 1;
      for (longint t = t0; t <= t1; t++) if (pause_rx_history[k][t%HistoryDepth]) return 0;
      return 1;
    endfunction

    // Shared free space, dynamic threshold and evictable space
    function int free_space(const ref int occupancy[NumClasses], input utm_config cfg);
      int f = NumCells;
      for (int k = 0; k < NumClasses; k++) begin
        int floor = cfg.klass[k].reserve + (cfg.klass[k].lossless ? cfg.klass[k].headroom : 0);
        f -= (occupancy[k] > floor) ? occupancy[k] : floor;
      end
      return f;
    endfunction

    // Room beside the lossless promises
    function int room(const ref int occupancy[NumClasses], input utm_config cfg);
      int g = NumCells;
      for (int k = 0; k < NumClasses; k++)
        g -= cfg.klass[k].lossless ? max2(occupancy[k], cfg.promise(k)) : occupancy[k];
      return g;
    endfunction

    function int threshold(int f, int alpha);
      int base = (f > 0) ? f : 0;
      int code = (alpha > AlphaMax) ? AlphaMax : alpha;
      if (code >= AlphaUnity) return base << (code - AlphaUnity);
      return base >> (AlphaUnity - code);
    endfunction

    function int evictable_term(utm_trial trial, int k, utm_config cfg);
      int r = cfg.klass[k].reserve;
      int over = trial.occupancy[k] - r;
      int busy = trial.inflight[k] - r;
      return ((over > 0) ? over : 0) - ((busy > 0) ? busy : 0);
    endfunction

    function int evictable(utm_trial trial, int c, utm_config cfg);
      int e = 0;
      for (int k = 0; k < c; k++) if (!cfg.klass[k].lossless) e += evictable_term(trial, k, cfg);
      return e;
    endfunction

    function bit trial_linked(utm_state st, utm_trial trial, int id);
      return st.stage[id] >= StageLinked || trial.linked.exists(id);
    endfunction

    // Tail of a queue as a pushout run would see it, or -1
    function int trial_tail(utm_state st, utm_trial trial, int q);
      for (int i = st.queue_list[q].size() - 1; i >= 0; i--) begin
        int id = st.queue_list[q][i];
        if (trial.evicted.exists(id) || trial.popped.exists(id)) continue;
        if (!trial_linked(st, trial, id)) continue;
        return id;
      end
      return -1;
    endfunction

    // Every outcome of one admission decision that the uncertain events allow
    function void evaluate(utm_state st, utm_packet p, const ref timed_event_t prior[$],
                           const ref timed_event_t in_run[$], input utm_config cfg, int version,
                           ref utm_outcome outcomes[$], ref int invalid);
      int count = prior.size();
      int limit;
      bit cut_only;
      int c = cfg.queue_class[p.queue];
      int n = p.cells();
      bit relevant[$];
      int open[$];

      // Links and pops change only in-flight cells and the victim candidates,
      // so they matter only to a pushout arrival, and only in its victim classes
      foreach (prior[i]) begin
        int k = st.charged[prior[i].id];
        bit matters = prior[i].stage == StageReleased ||
            (cfg.klass[c].pushout && !cfg.klass[c].lossless && k < c && !cfg.klass[k].lossless);
        relevant.push_back(matters);
        if (matters) open.push_back(i);
      end

      // Releases only lower occupancies, so an arrival admitted without a run
      // before any of them is admitted alike after every one
      if (open.size() > 0) begin
        utm_trial base = new();
        utm_outcome alone[$];
        int base_invalid = 0;
        bit none[$];
        foreach (prior[i]) none.push_back(0);
        base.occupancy = st.occupancy;
        base.inflight = st.inflight;
        base.victim_last = st.victim_last;
        decide_trial(st, p, base, in_run, cfg, c, n, version, none, alone, base_invalid);
        if (base_invalid == 0 && alone.size() == 1 && alone[0].admit && alone[0].victims.size() == 0) begin
          add_outcome(outcomes, alone[0], none);
          return;
        end
      end
      cut_only = open.size() > MaxUncertain;
      limit = cut_only ? open.size() + 1 : (1 << open.size());
      for (int mask = 0; mask < limit; mask++) begin
        utm_trial trial = new();
        bit ok = 1;
        bit chosen[$];
        for (int i = 0; i < count; i++) chosen.push_back(0);
        foreach (open[j]) chosen[open[j]] = cut_only ? (j < mask) : mask[j];
        trial.occupancy = st.occupancy;
        trial.inflight = st.inflight;
        trial.victim_last = st.victim_last;

        // Scenario consistency and effect
        for (int i = 0; i < count && ok; i++) begin
          int id = prior[i].id;
          if (!chosen[i] || st.status[id] != StAdmitted) continue;
          if (st.stage[id] >= prior[i].stage) continue;
          for (int j = 0; j < count; j++) begin
            if (chosen[j] || !relevant[j]) continue;
            if (prior[j].id == id && prior[j].stage < prior[i].stage &&
                st.stage[id] < prior[j].stage)
              ok = 0;
            if (prior[i].stage >= StagePopped && prior[j].stage == prior[i].stage &&
                st.status[prior[j].id] == StAdmitted && st.stage[prior[j].id] < prior[j].stage &&
                packets[prior[j].id].t_present < packets[id].t_present)
              ok = 0;
          end
        end
        if (!ok) continue;
        for (int i = 0; i < count; i++) begin
          int id = prior[i].id;
          int k = st.charged[id];
          int cells = packets[id].cells();
          if (!chosen[i] || st.status[id] != StAdmitted) continue;
          case (prior[i].stage)
            StageLinked:
            if (st.stage[id] < StageLinked && !trial.linked.exists(id)) begin
              trial.linked[id] = 1;
              trial.inflight[k] -= cells;
            end
            StagePopped:
            if (st.stage[id] < StagePopped && !trial.popped.exists(id)) begin
              if (st.stage[id] < StageLinked && !trial.linked.exists(id)) begin
                trial.linked[id] = 1;
                trial.inflight[k] -= cells;
              end
              trial.popped[id] = 1;
              trial.inflight[k] += cells;
            end
            StageReleased: begin
              trial.occupancy[k] -= cells;
              trial.inflight[k] -= cells;
            end
            default: ;
          endcase
        end
        decide_trial(st, p, trial, in_run, cfg, c, n, version, chosen, outcomes, invalid);
      end
    endfunction

    // Events that every scenario of an outcome had before the decision are
    // then known to precede every later decision of that branch
    function void add_outcome(ref utm_outcome outcomes[$], input utm_outcome o, input bit chosen[$]);
      foreach (outcomes[i]) begin
        if (outcomes[i].same(o)) begin
          foreach (chosen[j]) outcomes[i].seen_all[j] &= chosen[j];
          return;
        end
      end
      o.seen_all = chosen;
      outcomes.push_back(o);
    endfunction

    // Admission of one scenario, with pops that may land inside a pushout run
    function void decide_trial(utm_state st, utm_packet p, utm_trial start,
                               const ref timed_event_t in_run[$], input utm_config cfg, int c,
                               int n, int version, bit chosen[$], ref utm_outcome outcomes[$],
                               ref int invalid);
      utm_outcome o = new();
      int r;
      int s;
      int f;
      int t;
      int work = 0;
      utm_trial open[$];
      bit expanded[string];
      o.klass = c;
      o.version = version;
      o.in_use = stamp_in_use;
      o.refusals = stamp_refusals;
      t = 0;
      for (int k = 0; k < NumClasses; k++) t += start.occupancy[k];
      r = cfg.klass[c].reserve - start.occupancy[c];
      if (r < 0) r = 0;
      if (r > n) r = n;
      s = n - r;
      f = free_space(start.occupancy, cfg);

      if (cfg.klass[c].lossless) begin
        o.admit = start.occupancy[c] + n <= cfg.klass[c].reserve + cfg.klass[c].headroom;
        o.reason = o.admit ? DropNone : DropLossless;
      end else if (cfg.klass[c].pushout) begin
        if (s <= f) begin
          o.admit = 1;
        end else if (s > f + evictable(start, c, cfg)) begin
          o.admit = 0;
          o.reason = DropNoRoom;
        end else begin
          start.slack = f + evictable(start, c, cfg) - s;
          start.next_run_pop = 0;
          open.push_back(start);
          while (open.size() > 0) begin
            utm_trial trial = open.pop_back();
            int fnow = free_space(trial.occupancy, cfg);
            int victim = -1;
            int victim_class = -1;
            int victim_queue = -1;
            string key;

            // Pops that cannot land in the run
            while (trial.next_run_pop < in_run.size()) begin
              int id = in_run[trial.next_run_pop].id;
              if (st.status[id] != StAdmitted || st.stage[id] >= StagePopped || trial.popped.exists(id))
                trial.next_run_pop++;
              else break;
            end

            // Interleavings that reach one state are expanded once
            key = trial.key();
            if (expanded.exists(key)) continue;
            expanded[key] = 1;
            work++;
            if (work > worst_run_work) worst_run_work = work;
            if (work > MaxRunWork) begin
              fail($sformatf("%s: pushout scenarios past the model's limit", p.describe()));
              break;
            end
            if (s <= fnow) begin
              utm_outcome done = new();
              done.admit = 1;
              done.klass = c;
              done.version = version;
              done.in_use = stamp_in_use;
              done.refusals = stamp_refusals;
              done.victims = trial.victims;
              add_outcome(outcomes, done, chosen);
              continue;
            end

            // A later pop may land ahead of this victim step
            if (trial.next_run_pop < in_run.size()) begin
              int id = in_run[trial.next_run_pop].id;
              int k = st.charged[id];
              int cells = packets[id].cells();
              utm_trial other = trial.copy();
              bit allowed = !other.evicted.exists(id);
              if (k < c && !cfg.klass[k].lossless) begin
                if (cells > other.slack) allowed = 0;
                else other.slack -= cells;
              end
              if (allowed) begin
                if (st.stage[id] < StageLinked && !other.linked.exists(id)) begin
                  other.linked[id] = 1;
                  other.inflight[k] -= cells;
                end
                other.popped[id] = 1;
                other.inflight[k] += cells;
                other.next_run_pop++;
                open.push_back(other);
              end
            end

            // Next victim
            for (int k = 0; k < c && victim < 0; k++) begin
              if (cfg.klass[k].lossless || evictable_term(trial, k, cfg) <= 0) continue;
              for (int step = 1; step <= NumQueues && victim < 0; step++) begin
                int q = (trial.victim_last[k] + step) % NumQueues;
                int tail;
                if (cfg.queue_class[q] != k) continue;
                tail = trial_tail(st, trial, q);
                if (tail >= 0) begin
                  victim = tail;
                  victim_class = k;
                  victim_queue = q;
                end
              end
            end
            if (victim < 0 || packets[victim].seen) begin
              invalid++;
              continue;
            end
            trial.evicted[victim] = 1;
            trial.victims.push_back(victim);
            trial.victim_key = {trial.victim_key, $sformatf("%0d,", victim)};
            trial.victim_last[victim_class] = victim_queue;
            trial.occupancy[victim_class] -= packets[victim].cells();
            open.push_back(trial);
          end
          return;
        end
      end else begin
        int g = room(start.occupancy, cfg);
        o.admit = (s == 0 && n <= g) || (s <= f &&
                                         start.occupancy[c] + n - cfg.klass[c].reserve <=
                                         threshold(f, cfg.klass[c].alpha));
        o.reason = o.admit ? DropNone : (s == 0) ? DropPromise : DropThreshold;
      end
      if (o.admit && t + n > NumCells) begin
        o.admit = 0;
        o.reason = DropTotal;
      end
      add_outcome(outcomes, o, chosen);
    endfunction

    // Definite events reach every branch in time order
    function void apply_stage(utm_state st, int id, int stage);
      utm_packet p = packets[id];
      int k = st.charged[id];
      int n = p.cells();
      if (st.status[id] != StAdmitted) return;
      while (st.stage[id] < stage) begin
        case (st.stage[id])
          StageWritten: begin
            st.inflight[k] -= n;
            st.enqueued[p.queue]++;
          end
          StageLinked: begin
            st.inflight[k] += n;
            st.remove_from_queue(p.queue, id);
          end
          StagePopped: begin
            st.occupancy[k] -= n;
            st.inflight[k] -= n;
          end
          default: ;
        endcase
        st.stage[id]++;
      end
    endfunction

    function bit definite(timed_event_t e, longint a);
      if (e.stage == StageReleased) return e.t_max + 2 <= a;
      return e.t_max < a;
    endfunction

    function void apply_definite(longint a);
      timed_event_t keep[$];
      foreach (events[i]) begin
        if (definite(events[i], a)) begin
          foreach (branches[b]) apply_stage(branches[b], events[i].id, events[i].stage);
        end else keep.push_back(events[i]);
      end
      events = keep;
    endfunction

    // Last cycle of the link of a packet. A decision that waits for a
    // COMMIT moves the specification's limit from LinkIdle to LinkHeld, and
    // each further COMMIT that holds it adds LinkHeldFurther. LinkMax keeps
    // its margin over the limit for an egress that does not idle.
    function longint link_deadline(utm_packet p);
      int held = 0;
      for (int v = 1; v < ingress.size(); v++)
        if (ingress_from[v] <= p.decide_high && ingress_until[v] >= p.t_first) held++;
      if (held == 0) return p.t_last + LinkMax + p.link_extra;
      return p.t_last + LinkMax + p.link_extra - LinkIdle + LinkHeld + (held - 1) * LinkHeldFurther;
    endfunction

    // Earlier arrivals that may still wait behind the same walk as p
    function int held_ahead(utm_packet p, longint walk_end);
      int count = 0;
      foreach (epoch_packets[i]) begin
        utm_packet x = packets[epoch_packets[i]];
        if (x.id != p.id && x.decided && x.t_first < p.t_first && x.decide_high >= walk_end) count++;
      end
      return (count > HeldMax) ? HeldMax : count;
    endfunction

    // Window of the decision start of a packet, or 0 while still open
    function bit decision_window(utm_packet p, output longint low, output longint high);
      longint bound = max2(p.t_first + DecideMax + p.link_extra, last_run_end);
      low = p.t_first;

      if (p.finished && p.error == LenOk)
        bound = min2(bound, max2(p.t_last + LinkMax + p.link_extra, last_run_end));

      // An arrival held by a COMMIT written before its decision waits for the
      // walk, and the held requests are then taken three cycles apart. The
      // beat FIFO holds at most HeldMax of them ahead of this one.
      for (int v = 1; v < ingress.size(); v++)
        if (ingress_from[v] <= bound && ingress_until[v] > bound)
          bound = (ingress_until[v] == Never) ? Never :
              ingress_until[v] + 4 + HeldSpacing * held_ahead(p, ingress_until[v]);

      // Later beats cannot enter the beat FIFO before this packet's first beat left it
      if (in_beats > p.first_beat + 17) bound = min2(bound, in_beat_time[(p.first_beat+17)%4096] + 4);
      if (p.seen) bound = min2(bound, p.t_present - 1);
      if (bound < low) bound = low;
      high = bound;
      if (flush_until >= 0) begin
        if (high > flush_until) high = max2(low, flush_until);
        return 1;
      end
      return cycle > high + 1;
    endfunction

    function void apply_outcome(utm_state st, utm_packet p, utm_outcome o);
      int q = p.queue;
      int n = p.cells();
      if (o.version > st.version) replay_entry(st, o);
      if (p.tuser_class != o.klass) begin
        st.mismatch_max++;
        st.mismatch_min++;
      end
      foreach (o.victims[i]) begin
        int id = o.victims[i];
        int k = st.charged[id];
        if (st.stage[id] < StageLinked) apply_stage(st, id, StageLinked);
        st.status[id] = StEvicted;
        st.evicted_by[id] = p.id;
        st.occupancy[k] -= packets[id].cells();
        st.remove_from_queue(packets[id].queue, id);
        st.pushed[packets[id].queue]++;
        st.victim_last[k] = packets[id].queue;
      end
      if (o.victims.size() > 0) st.run_length[p.id] = o.victims.size();
      if (o.admit) begin
        st.status[p.id] = StAdmitted;
        st.stage[p.id] = StageWritten;
        st.charged[p.id] = o.klass;
        st.first_class[p.id] = o.klass;
        st.occupancy[o.klass] += n;
        st.inflight[o.klass] += n;
        st.queue_list[q].push_back(p.id);
        st.note_peak();
        if (p.error != LenOk) begin
          // Discard credit is back prior the next decision
          st.status[p.id] = StDiscarded;
          st.occupancy[o.klass] -= n;
          st.inflight[o.klass] -= n;
          st.remove_from_queue(q, p.id);
          st.dropped[q]++;
          st.length_errors_min++;
          st.length_errors_max++;
          st.length_error_min = 1;
          st.length_error_max = 1;
        end
      end else begin
        st.status[p.id] = StDropped;
        st.dropped[q]++;
        if (o.reason == DropLossless) st.lossless_drop = 1;
      end
    endfunction

    // The walk of a map commit moves linked cells to the new class. A packet
    // that has left already shows which class it was popped under.
    function void switch_version(utm_state st, int version);
      utm_config next = ingress[version];
      for (int q = 0; q < NumQueues; q++) begin
        for (int i = 0; i < st.queue_list[q].size(); i++) begin
          int id = st.queue_list[q][i];
          int from = st.charged[id];
          int to = next.queue_class[q];
          int n = packets[id].cells();
          class_move_t move;
          if (st.status[id] != StAdmitted || from == to) continue;
          if (packets[id].seen && packets[id].out_class != to) continue;
          move.id = id;
          move.from = from;
          move.to = to;
          move.version = version;
          st.moves.push_back(move);
          st.occupancy[from] -= n;
          st.occupancy[to] += n;
          if (st.stage[id] < StageLinked) begin
            st.inflight[from] -= n;
            st.inflight[to] += n;
          end
          st.charged[id] = to;
        end
      end
      st.note_peak();
      st.version = version;
      st.in_use = version;
    endfunction

    function void sample_decision(utm_state st, utm_packet p, utm_outcome o,
                                  const ref timed_event_t prior[$], const ref timed_event_t in_run[$]);
      utm_config cfg = ingress[o.in_use];
      int k = o.klass;
      bit release_open = 0;
      bit pop_open = 0;
      int result = -1;
      if (cfg.klass[k].lossless) result = o.admit ? LosslessAdmit : LosslessDrop;
      else if (cfg.klass[k].pushout) begin
        if (o.admit) result = (o.victims.size() > 0) ? PushoutEvict : PushoutAdmit;
        else if (o.reason == DropNoRoom) result = PushoutNoRoom;
      end else result = o.admit ? LossyAdmit : (o.reason == DropPromise) ? LossyPromiseDrop : LossyDrop;
      if (result >= 0) cov.admission_cg.sample(result, free_space(st.occupancy, cfg) < 0);
      if (o.victims.size() == 0) return;

      foreach (o.victims[i]) cov.victim_cg.sample(st.charged[o.victims[i]], o.victims.size());

      // Pops and releases whose cycle is open around the run
      foreach (prior[i]) begin
        if (prior[i].stage >= StagePopped && st.status[prior[i].id] == StAdmitted &&
            st.stage[prior[i].id] < prior[i].stage)
          release_open = 1;
      end
      foreach (in_run[i]) begin
        if (st.status[in_run[i].id] == StAdmitted && st.stage[in_run[i].id] < StagePopped) pop_open = 1;
      end
      cov.pushout_egress_cg.sample(release_open, pop_open);
    endfunction

    function void decide(utm_packet p, longint low, longint high);
      timed_event_t prior[$];
      timed_event_t in_run[$];
      utm_state next[$];
      int versions[$];
      p.decide_low = low;
      p.decide_high = high;
      foreach (events[i]) begin
        if (events[i].id == p.id && events[i].stage == StageLinked && !p.seen)
          events[i].t_max = max2(events[i].t_max, link_deadline(p));
      end
      decisions++;

      if (p.error != LenOk) cov.length_error_cg.sample(p.error);

      // Declared length out of range never reaches admission
      if (!p.length_valid()) begin
        cov.admission_cg.sample(LengthDrop, 0);
        foreach (branches[b]) begin
          utm_state st = branches[b];
          st.status[p.id] = StDropped;
          st.dropped[p.queue]++;
          st.length_errors_min++;
          st.length_errors_max++;
          st.length_error_min = 1;
          st.length_error_max = 1;
        end
        p.decided = 1;
        return;
      end

      apply_definite(low);
      foreach (events[i]) begin
        if (events[i].t_min <= high) prior.push_back(events[i]);
        if (events[i].stage == StagePopped && events[i].t_min <= high + longint'(RunCycles))
          in_run.push_back(events[i]);
      end
      in_run.sort() with (packets[item.id].t_present);

      // Configuration versions this decision may have used
      for (int v = 0; v < ingress.size(); v++) begin
        if (v > 0 && ingress_from[v] > high) continue;
        if (v + 1 < ingress.size() && ingress_until[v+1] != Never && ingress_until[v+1] + 2 < low)
          continue;
        versions.push_back(v);
      end

      foreach (branches[b]) begin
        utm_state st = branches[b];
        utm_outcome outcomes[$];
        int invalid = 0;
        verdict_failure = "";
        foreach (versions[i]) begin
          utm_entry entries[$];
          if (versions[i] < st.version) continue;

          // A decision after a newer COMMIT sees the cells that its walk moved,
          // or the old settings where the COMMIT was refused
          entry_paths(st, versions[i], high, 0, entries);
          foreach (entries[j]) begin
            stamp_in_use = entries[j].state.in_use;
            stamp_refusals = entries[j].refusals;
            evaluate(entries[j].state, p, prior, in_run, config_of(entries[j].state), versions[i], outcomes,
                     invalid);
          end
        end
        if (outcomes.size() == 0) begin
          st.reason = (verdict_failure != "") ? verdict_failure :
              $sformatf("no outcome of the decision on %s fits what has left", p.describe());
          if (branches.size() == 1) report_divergence(st.reason);
          continue;
        end
        if (debug && b == 0 && outcomes.size() == 1 && !outcomes[0].admit &&
            ingress_config().class_pushout(ingress_config().queue_class[p.queue])) begin
          utm_trial t = new();
          t.occupancy = st.occupancy;
          t.inflight = st.inflight;
          note($sformatf("%s dropped (reason %0d): F %0d, E %0d, O %p, I %p, window %0d..%0d, %0d uncertain",
                         p.describe(), outcomes[0].reason, free_space(st.occupancy, ingress_config()),
                         evictable(t, 5, ingress_config()), st.occupancy, st.inflight, low, high,
                         prior.size()));
        end
        if (outcomes.size() > 1 && debug && b == 0) begin
          string text = $sformatf("open decision on %s, window %0d..%0d:", p.describe(), low, high);
          foreach (prior[i])
            text = {text, $sformatf(" [%0d stage %0d %0d..%0d]", prior[i].id, prior[i].stage,
                                    prior[i].t_min, prior[i].t_max)};
          foreach (outcomes[i]) text = {text, " | ", outcomes[i].describe()};
          text = {text, $sformatf(" (branches %0d, pending %0d, probes %0d/%0d)", branches.size(),
                                  pending.size(), probe_requests.size(), probe_results.size())};
          note(text);
        end
        if (outcomes.size() > 1) begin
          probe_t request;
          int seen[int];
          ambiguous++;
          forks += outcomes.size() - 1;
          request.after = high + 24;
          foreach (outcomes[i]) request.after = max2(request.after, high + 24 + 2 * outcomes[i].victims.size());
          request.kind = ReadDrop;
          request.index = p.queue;
          ask(request);
          foreach (outcomes[i]) begin
            foreach (outcomes[i].victims[j]) begin
              int q = packets[outcomes[i].victims[j]].queue;
              if (seen.exists(q)) continue;
              seen[q] = 1;
              request.kind = ReadPushout;
              request.index = q;
              ask(request);
            end
          end
        end
        if (b == 0) begin
          utm_trial view = new();
          view.occupancy = st.occupancy;
          view.inflight = st.inflight;
          p.free_seen = free_space(st.occupancy, ingress[outcomes[0].in_use]);
          p.evictable_seen = evictable(view, outcomes[0].klass, ingress[outcomes[0].in_use]);
          p.outcomes = outcomes.size();
          p.admitted = outcomes[0].admit;
          p.victim_count = outcomes[0].victims.size();
          sample_decision(st, p, outcomes[0], prior, in_run);
        end
        foreach (prior[i]) begin
          if (prior[i].stage == StageLinked && st.status[prior[i].id] == StAdmitted &&
              st.stage[prior[i].id] < StageLinked && ingress_config().class_pushout(
              ingress_config().queue_class[p.queue]))
            hit("pushout_decision_with_link_pending");
          if (prior[i].stage == StagePopped && ingress_config().class_pushout(
              ingress_config().queue_class[p.queue]))
            hit("pushout_decision_with_pop_pending");
        end
        foreach (outcomes[i]) begin
          utm_state target = (i == outcomes.size() - 1) ? st : st.copy();
          if (outcomes.size() > 1) begin
            foreach (outcomes[i].seen_all[j])
              if (outcomes[i].seen_all[j]) apply_stage(target, prior[j].id, prior[j].stage);
          end
          apply_outcome(target, p, outcomes[i]);
          if (outcomes[i].victims.size() > 0) begin
            hit("pushout");
            if (outcomes[i].victims.size() > 1) hit("pushout_several");
          end
          if (!outcomes[i].admit) hit($sformatf("drop_reason_%0d", outcomes[i].reason));
          next.push_back(target);
        end
      end
      if (next.size() == 0) begin
        lost = 1;
        next.push_back(branches[0]);
      end
      if (p.victim_count > 0 && high + 4 + 2 * p.victim_count > last_run_end)
        last_run_end = high + 4 + 2 * p.victim_count;
      branches = next;
      if (branches.size() > 1) merge_branches();
      if (branches.size() > most_branches) most_branches = branches.size();
      if (branches.size() > MaxBranches) begin
        fail($sformatf("the model cannot follow the design: %0d open outcomes at %s",
                       branches.size(), p.describe()));
        branches = '{branches[0]};
        lost = 1;
      end
      p.decided = 1;
    endfunction

    // Branches that decide the future alike become one. The merged branch
    // keeps every run and, for each victim, the earliest and the latest
    // arrival that took it, so the windows of the reads span both histories.
    function void merge_branches();
      utm_state kept[$];
      foreach (branches[b]) begin
        utm_state st = branches[b];
        utm_state twin = null;
        foreach (kept[i]) begin
          if (kept[i].same_future(st)) begin
            twin = kept[i];
            break;
          end
        end
        if (twin == null) begin
          kept.push_back(st);
          continue;
        end
        foreach (st.run_length[id])
          if (!twin.run_length.exists(id) || twin.run_length[id] < st.run_length[id])
            twin.run_length[id] = st.run_length[id];
        twin.merged_runs = -1;
        foreach (epoch_packets[j]) begin
          int id = epoch_packets[j];
          int early;
          int late;
          if (twin.status[id] != StEvicted) continue;
          early = twin.evicted_by[id];
          late = eviction_latest(twin, id);
          if (packets[st.evicted_by[id]].decide_low < packets[early].decide_low)
            early = st.evicted_by[id];
          if (packets[eviction_latest(st, id)].decide_low > packets[late].decide_low)
            late = eviction_latest(st, id);
          twin.evicted_by[id] = early;
          if (late != early) twin.evicted_late[id] = late;
        end
        for (int k = 0; k < NumClasses; k++) if (st.peak[k] > twin.peak[k]) twin.peak[k] = st.peak[k];
        if (st.peak_total > twin.peak_total) twin.peak_total = st.peak_total;
        merged++;
      end
      branches = kept;
    endfunction

    function int eviction_latest(utm_state st, int id);
      return st.evicted_late.exists(id) ? st.evicted_late[id] : st.evicted_by[id];
    endfunction

    // Window of the eviction of a victim
    function void eviction_window(utm_state st, int id, output longint t_min, output longint t_max);
      t_min = packets[st.evicted_by[id]].decide_low;
      t_max = decision_end(st, packets[eviction_latest(st, id)]);
    endfunction

    function void report_divergence(string reason);
      if (!lost) fail({"model and design diverge: ", reason});
      lost = 1;
    endfunction

    // Order, class and presence of a packet that left
    function void egress_check(utm_packet p);
      utm_state alive[$];
      string reason;
      foreach (branches[b]) begin
        utm_state st = branches[b];
        int q = p.queue;
        int head = -1;
        if (st.status[p.id] != StAdmitted) begin
          st.reason = $sformatf("%s left, but the model has it %s", p.describe(),
                                st.status[p.id] == StDropped ? "dropped" :
                                st.status[p.id] == StEvicted ? "pushed out" : "discarded");
          reason = st.reason;
          continue;
        end
        for (int i = 0; i < st.queue_list[q].size(); i++) begin
          if (!packets[st.queue_list[q][i]].checked) begin
            head = st.queue_list[q][i];
            break;
          end
        end
        if (head != p.id) begin
          st.reason = $sformatf("%s left ahead of packet %0d of its queue", p.describe(), head);
          reason = st.reason;
          continue;
        end
        if (st.charged[p.id] != p.out_class) begin
          int old_class = st.charged[p.id];
          bit moved = 0;
          for (int v = st.version + 1; v < ingress.size(); v++)
            if (ingress[v].queue_class[q] == p.out_class) moved = 1;
          for (int v = 0; v < st.version; v++)
            if (!st.was_refused(v) && ingress[v].queue_class[q] == p.out_class &&
                p.choose_low <= ingress_until[st.version])
              moved = 1;
          if (!moved) begin
            st.reason = $sformatf("%s left with class %0d where the model charged class %0d",
                                  p.describe(), p.out_class, old_class);
            reason = st.reason;
            continue;
          end
          record_egress_move(st, p, old_class);
          st.occupancy[old_class] -= p.cells();
          st.occupancy[p.out_class] += p.cells();
          if (st.stage[p.id] >= StagePopped) begin
            st.inflight[old_class] -= p.cells();
            st.inflight[p.out_class] += p.cells();
          end
          st.charged[p.id] = p.out_class;
          st.note_peak();
          hit("class_moved_at_egress");
        end
        alive.push_back(st);
      end
      p.checked = 1;
      if (alive.size() == 0) begin
        report_divergence(reason);
        return;
      end
      branches = alive;
      schedule_check(p);
    endfunction

    // Bounded rules of the scheduler
    function void schedule_check(utm_packet p);
      utm_state st = branches[0];
      int c = p.out_class;
      longint w0 = p.choose_low;
      longint w1 = p.t_present - 1;
      if (branches.size() != 1 || w1 < w0 || !egress_settled(w0 - 2, p.t_present)) return;
      if (ingress.size() > 1 && ingress_until[ingress.size()-1] >= w0) return;

      // Paused class chosen
      if (paused_throughout(c, w0 - 2, w1))
        fail($sformatf("%s was chosen while pause_rx[%0d] was high from cycle %0d to %0d",
                       p.describe(), c, w0 - 2, w1));

      // Strict classes first
      if (egress.any_shaping()) return;
      for (int h = NumClasses - 1; h >= 0; h--) begin
        bit above_pushout = 0;
        if (!egress.klass[h].strict) continue;
        if (egress.klass[c].strict && h <= c) continue;
        for (int k = h + 1; k < NumClasses; k++) if (ingress_config().class_pushout(k)) above_pushout = 1;
        if (above_pushout || !unpaused_throughout(h, w0 - 2, w1)) continue;
        for (int q = 0; q < NumQueues; q++) begin
          if (ingress_config().queue_class[q] != h) continue;
          for (int i = 0; i < st.queue_list[q].size(); i++) begin
            utm_packet x = packets[st.queue_list[q][i]];
            if (x.checked || !x.finished || !x.decided || link_deadline(x) >= w0) continue;
            fail($sformatf("%s of class %0d was chosen while strict class %0d held %s from cycle %0d",
                           p.describe(), c, h, x.describe(), link_deadline(x)));
            return;
          end
        end
      end
      hit("strict_check");
    endfunction

    // Egress packet contents
    function void egress_compare(utm_packet p, const ref byte unsigned bytes[$],
                                 const ref logic [15:0] keeps[$], input int queue);
      int expected_beats = beats_of_length(p.length);
      if (p.error != LenOk) begin
        fail($sformatf("%s with a length error left the block", p.describe()));
        return;
      end
      if (queue != p.queue) fail($sformatf("%s left with queue %0d", p.describe(), queue));
      if (keeps.size() != expected_beats) begin
        fail($sformatf("%s left in %0d beats, expected %0d", p.describe(), keeps.size(),
                       expected_beats));
        return;
      end
      foreach (keeps[i]) begin
        logic [15:0] want = (i == expected_beats - 1) ? keep_of_length(p.length) : 16'hFFFF;
        if (keeps[i] !== want) begin
          fail($sformatf("%s beat %0d has TKEEP %h, expected %h", p.describe(), i, keeps[i], want));
          return;
        end
      end
      for (int i = 0; i < p.length; i++) begin
        if (bytes[i] !== p.data[i]) begin
          fail($sformatf("%s byte %0d is %h, expected %h", p.describe(), i, bytes[i], p.data[i]));
          return;
        end
      end
      cov.size_cg.sample(p.length);
      if (measure) begin
        class_bytes[p.out_class] += p.length;
        queue_bytes[p.queue] += p.length;
        class_packets[p.out_class]++;
      end
    endfunction

    // Decisions and egress checks as far as the observations allow
    function void advance();
      forever begin
        bit progress = 0;

        // A packet that left before the next decision opens is checked ahead
        // of it, because that decision takes the pop as done and removes the
        // packet from its queue
        bit egress_first = egress_pending.size() > 0 && pending.size() > 0 &&
            packets[egress_pending[0]].decided &&
            packets[egress_pending[0]].t_present < packets[pending[0]].t_first;
        if (pending.size() > 0 && !egress_first) begin
          utm_packet p = packets[pending[0]];
          longint low;
          longint high;
          if (p.aborted) begin
            pending.pop_front();
            progress = 1;
          end else if (decision_window(p, low, high) && horizon() >= high) begin
            decide(p, low, high);
            pending.pop_front();
            progress = 1;
          end
        end
        if (!progress && egress_pending.size() > 0) begin
          utm_packet p = packets[egress_pending[0]];
          if (p.decided) begin
            egress_pending.pop_front();
            if (!lost) egress_check(p);
            progress = 1;
          end
        end
        if (!progress && probe_results.size() > 0) begin
          probe_t result = probe_results[0];
          if (read_ready(result)) begin
            void'(probe_results.pop_front());
            if (!lost) apply_probe(result);
            progress = 1;
          end
        end
        if (!progress) break;
      end
      settle_versions();
      retire_egress();
    endfunction

    // Everything observed so far, decided as of cycle t
    function void flush(longint t);
      flush_until = t;
      advance();
      apply_definite(t);
      flush_until = -1;
    endfunction

    // Branches that cannot be right once the egress has drained
    function void check_drained();
      utm_state alive[$];
      string reason;
      foreach (branches[b]) begin
        utm_state st = branches[b];
        bit ok = 1;
        for (int q = 0; q < NumQueues && ok; q++) begin
          for (int i = 0; i < st.queue_list[q].size(); i++) begin
            int id = st.queue_list[q][i];
            if (st.status[id] == StAdmitted && !packets[id].seen) begin
              st.reason = $sformatf("%s was admitted but never left", packets[id].describe());
              reason = st.reason;
              ok = 0;
              break;
            end
          end
        end
        if (ok) alive.push_back(st);
      end
      if (alive.size() == 0) report_divergence(reason);
      else branches = alive;
    endfunction

    // Branches whose counters disagree with a register value
    function bit prune(string name, int q, longint value);
      utm_state alive[$];
      string reason;
      foreach (branches[b]) begin
        utm_state st = branches[b];
        longint want;
        bit ok = 1;
        case (name)
          "ENQ": want = st.enqueued[q] & 40'hFF_FFFF_FFFF;
          "DROP": want = st.dropped[q] & 40'hFF_FFFF_FFFF;
          "PUSH": want = st.pushed[q] & 40'hFF_FFFF_FFFF;
          "OCCUPANCY": want = st.occupancy[q];
          "TOTAL": want = st.total();
          default: want = value;
        endcase
        if (name == "LENGTH_ERRORS")
          ok = value >= (st.length_errors_min & 32'hFFFF_FFFF) &&
              value <= (st.length_errors_max & 32'hFFFF_FFFF);
        else if (name == "CLASS_MISMATCH")
          ok = value >= (st.mismatch_min & 32'hFFFF_FFFF) && value <= (st.mismatch_max & 32'hFFFF_FFFF);
        else ok = value == want;
        if (!ok) begin
          st.reason = $sformatf("%s of %0d reads %0d, model %0d", name, q, value,
                                (name == "LENGTH_ERRORS") ? st.length_errors_min :
                                (name == "CLASS_MISMATCH") ? st.mismatch_min : want);
          reason = st.reason;
        end else alive.push_back(st);
      end
      if (alive.size() == 0) begin
        fail(reason);
        return 0;
      end
      branches = alive;
      return 1;
    endfunction

    // Branches whose sticky error bits disagree with a read of ERROR
    function void prune_errors(int value);
      utm_state alive[$];
      string reason;
      foreach (branches[b]) begin
        utm_state st = branches[b];
        string why = "";
        if (((value >> ErrorLosslessDrop) & 1) != st.lossless_drop)
          why = $sformatf("ERROR.LOSSLESS_DROP reads %0d, model %0d", (value >> ErrorLosslessDrop) & 1,
                          st.lossless_drop);
        else if (((value >> ErrorCommitRefused) & 1) != st.commit_refused)
          why = $sformatf("ERROR.COMMIT_REFUSED reads %0d, model %0d", (value >> ErrorCommitRefused) & 1,
                          st.commit_refused);
        else if (((value >> ErrorLength) & 1) < st.length_error_min ||
                 ((value >> ErrorLength) & 1) > st.length_error_max)
          why = $sformatf("ERROR.LENGTH_ERROR reads %0d, model %0d", (value >> ErrorLength) & 1,
                          st.length_error_min);
        if (why == "") alive.push_back(st);
        else reason = why;
      end
      if (alive.size() == 0) fail(reason);
      else branches = alive;
    endfunction

    // One read of a counter answers every open outcome that it can tell apart
    function void ask(probe_t request);
      foreach (probe_requests[i]) begin
        if (probe_requests[i].kind == request.kind && probe_requests[i].index == request.index) begin
          probe_requests[i].after = max2(probe_requests[i].after, request.after);
          return;
        end
      end
      probe_requests.push_back(request);
    endfunction

    // Reads in traffic are settled once every decision, egress packet and
    // release that could precede them is known
    function bit read_ready(probe_t r);
      if (pending.size() > 0 && packets[pending[0]].t_first <= r.t_end) return 0;
      if (egress_pending.size() > 0 && packets[egress_pending[0]].t_present <= r.t_end) return 0;
      if ((r.kind == ReadClass || r.kind == ReadTotal) && horizon() < r.t_end) return 0;
      return 1;
    endfunction

    // Last cycle of a decision, with the run of an arrival that evicts
    function longint decision_end(utm_state st, utm_packet x);
      longint t = x.decide_high + DecideSlack;
      if (st.run_length.exists(x.id)) t += 2 * st.run_length[x.id];
      return t;
    endfunction

    // Cycles of the runs of a branch as sorted disjoint spans, built again
    // when a run is added
    function void merge_runs(utm_state st);
      change_t spans[$];
      if (st.merged_runs == st.run_length.num()) return;
      foreach (st.run_length[id]) begin
        change_t span;
        span.t = packets[id].decide_low;
        span.delta = int'(decision_end(st, packets[id]) - span.t);
        spans.push_back(span);
      end
      spans.sort() with (item.t);
      st.run_from.delete();
      st.run_to.delete();
      foreach (spans[i]) begin
        longint last = spans[i].t + spans[i].delta;
        if (st.run_to.size() > 0 && spans[i].t <= st.run_to[st.run_to.size()-1] + 1)
          st.run_to[st.run_to.size()-1] = max2(st.run_to[st.run_to.size()-1], last);
        else begin
          st.run_from.push_back(spans[i].t);
          st.run_to.push_back(last);
        end
      end
      st.merged_runs = st.run_length.num();
    endfunction

    // Links into victim classes and credits that meet a run wait for its end.
    // Only the last span that starts by t_max can reach past it.
    function longint after_runs(utm_state st, longint t_min, longint t_max);
      int low = 0;
      int high;
      if (t_max == Never) return Never;
      merge_runs(st);
      high = st.run_from.size() - 1;
      if (high < 0 || st.run_from[0] > t_max) return t_max;
      while (low < high) begin
        int middle = (low + high + 1) / 2;
        if (st.run_from[middle] <= t_max) low = middle;
        else high = middle - 1;
      end
      if (st.run_to[low] >= t_min && st.run_to[low] > t_max) return st.run_to[low];
      return t_max;
    endfunction

    function void link_window(utm_state st, utm_packet x, output longint t_min, output longint t_max);
      t_min = Never;
      t_max = Never;
      if (!x.finished) return;
      t_min = x.t_last + 1;
      if (x.seen) t_max = x.t_present - 1;
      else t_max = after_runs(st, t_min, link_deadline(x));
      if (st.status[x.id] == StEvicted)
        t_max = min2(t_max, decision_end(st, packets[eviction_latest(st, x.id)]));
    endfunction

    // A discard returns its charge once its last beat is in, before the next decision
    function void discard_window(utm_state st, utm_packet x, output longint t_min, output longint t_max);
      t_min = x.decide_low;
      t_max = x.finished ? after_runs(st, t_min, max2(x.decide_high, x.t_last) + DecideSlack) : Never;
    endfunction

    // Counts of ENQ, DROP or PUSH of a queue that a read may return
    function void counter_window(utm_state st, probe_t r, output longint low, output longint high);
      low = 0;
      high = 0;
      foreach (queue_packets[r.index][j]) begin
        utm_packet x = packets[queue_packets[r.index][j]];
        int status = st.status[x.id];
        longint t_min = Never;
        longint t_max = Never;
        if (!x.decided) continue;
        case (r.kind)
          ReadEnqueue:
          if ((status == StAdmitted || status == StEvicted) && x.error == LenOk)
            link_window(st, x, t_min, t_max);
          ReadDrop:
          if (status == StDropped) begin
            t_min = x.decide_low;
            t_max = decision_end(st, x);
          end else if (status == StDiscarded) discard_window(st, x, t_min, t_max);
          ReadPushout:
          if (status == StEvicted) eviction_window(st, x.id, t_min, t_max);
          default: ;
        endcase
        if (t_max < r.t) low++;
        if (t_min <= r.t_end) high++;
      end
    endfunction

    // A branch as a read sees it, with the walks that may have run before the
    // read already applied
    function utm_state reading_view(utm_state st, longint t_end);
      utm_state view = st;
      for (int v = st.version + 1; v < ingress.size(); v++) begin
        if (ingress_from[v] > t_end) break;
        if (view == st) view = st.copy();
        enter_version(view, v, possible_verdicts(view, v, t_end) == (1 << CommitRefused), 0);
      end
      return view;
    endfunction

    // Every change of the class occupancies in this epoch, with its window
    function void occupancy_events(utm_state st, ref occupancy_event_t list[$]);
      foreach (epoch_packets[j]) begin
        utm_packet x = packets[epoch_packets[j]];
        int status = st.status[x.id];
        occupancy_event_t e;
        if (!x.decided || (status != StAdmitted && status != StEvicted && status != StDiscarded))
          continue;
        e.cells = x.cells();

        // Charge
        e.minus = -1;
        e.plus = st.first_class[x.id];
        e.t_min = x.decide_low;
        e.t_max = decision_end(st, x);
        list.push_back(e);

        // Eviction, discard or release
        e.minus = st.charged[x.id];
        e.plus = -1;
        if (status == StEvicted) begin
          eviction_window(st, x.id, e.t_min, e.t_max);
          list.push_back(e);
        end else if (status == StDiscarded) begin
          discard_window(st, x, e.t_min, e.t_max);
          list.push_back(e);
        end else if (x.seen) begin
          e.t_min = x.choose_low;
          e.t_max = after_runs(st, e.t_min, x.done ? x.t_out_last + ReleaseLag : Never);
          list.push_back(e);
        end
      end

      // Walks
      foreach (st.moves[i]) begin
        occupancy_event_t e;
        e.minus = st.moves[i].from;
        e.plus = st.moves[i].to;
        e.cells = packets[st.moves[i].id].cells();
        e.t_min = ingress_from[st.moves[i].version];
        e.t_max = ingress_until[st.moves[i].version];
        list.push_back(e);
      end
    endfunction

    // Change of class k, or of the total for k < 0
    function int occupancy_delta(occupancy_event_t e, int k);
      if (k < 0) return ((e.plus >= 0) ? e.cells : 0) - ((e.minus >= 0) ? e.cells : 0);
      return ((e.plus == k) ? e.cells : 0) - ((e.minus == k) ? e.cells : 0);
    endfunction

    function void occupancy_window(const ref occupancy_event_t list[$], input int k, longint t,
                                   longint t_end, output longint low, output longint high);
      low = 0;
      high = 0;
      foreach (list[i]) begin
        int d = occupancy_delta(list[i], k);
        if (d == 0) continue;
        if (list[i].t_max < t) begin
          low += d;
          high += d;
        end else if (list[i].t_min <= t_end) begin
          if (d > 0) high += d;
          else low += d;
        end
      end
    endfunction

    // Largest value of a running sum of changes over the cycles first to last
    function longint largest(change_t changes[$], longint first, longint last);
      longint value = 0;
      longint best;
      int i = 0;
      changes.sort() with (item.t);
      while (i < changes.size() && changes[i].t <= first) value += changes[i++].delta;
      best = value;
      while (i < changes.size() && changes[i].t <= last) begin
        longint at = changes[i].t;
        while (i < changes.size() && changes[i].t == at) value += changes[i++].delta;
        if (value > best) best = value;
      end
      return best;
    endfunction

    // The mark is at least the smallest occupancy the events allow at the end
    // of each cycle since the restart, and at most the largest
    function void mark_window(const ref occupancy_event_t list[$], input int k, probe_t r,
                              output longint low, output longint high);
      change_t lowest[$];
      change_t highest[$];
      foreach (list[i]) begin
        int d = occupancy_delta(list[i], k);
        change_t early;
        change_t late;
        if (d == 0) continue;
        early.t = list[i].t_min;
        early.delta = d;
        late.t = list[i].t_max;
        late.delta = d;
        if (d > 0) begin
          highest.push_back(early);
          lowest.push_back(late);
        end else begin
          highest.push_back(late);
          lowest.push_back(early);
        end
      end
      low = largest(lowest, r.since_end, max2(r.since_end, r.t - 1));
      high = largest(highest, r.since, r.t_end);
    endfunction

    function string read_name(probe_t r);
      case (r.kind)
        ReadEnqueue: return $sformatf("ENQ of queue %0d", r.index);
        ReadDrop: return $sformatf("DROP of queue %0d", r.index);
        ReadPushout: return $sformatf("PUSH of queue %0d", r.index);
        ReadClass: return $sformatf("CLASS_OCCUPANCY of class %0d", r.index);
        default: return "TOTAL_OCCUPANCY";
      endcase
    endfunction

    // A read in traffic against the window of every branch. Branches outside
    // it are dropped, and a read that fits none fails.
    function void apply_probe(probe_t result);
      utm_state alive[$];
      string reason;
      probes++;
      if (reads_by_kind.exists(result.kind)) reads_by_kind[result.kind]++;
      else reads_by_kind[result.kind] = 1;
      foreach (branches[b]) begin
        utm_state st = branches[b];
        longint low;
        longint high;
        bit ok;
        if (result.kind == ReadClass || result.kind == ReadTotal) begin
          occupancy_event_t list[$];
          int k = (result.kind == ReadTotal) ? -1 : result.index;
          longint mark_low;
          longint mark_high;
          occupancy_events(reading_view(st, result.t_end), list);
          occupancy_window(list, k, result.t, result.t_end, low, high);
          mark_window(list, k, result, mark_low, mark_high);
          ok = result.value >= low && result.value <= high && result.mark >= mark_low &&
              result.mark <= mark_high && result.mark >= result.value;
          if (!ok)
            st.reason = $sformatf(
                "%s read %0d with mark %0d in cycles %0d to %0d, model %0d to %0d with mark %0d to %0d",
                read_name(result), result.value, result.mark, result.t, result.t_end, low, high,
                mark_low, mark_high);
        end else begin
          counter_window(st, result, low, high);
          ok = result.value >= low && result.value <= high;
          if (!ok)
            st.reason = $sformatf("%s read %0d in cycles %0d to %0d, model between %0d and %0d",
                                  read_name(result), result.value, result.t, result.t_end, low, high);
        end
        if (b == 0 && low == high) exact_reads++;
        if (ok) alive.push_back(st);
        else reason = st.reason;
      end
      if (alive.size() == 0) fail(reason);
      else branches = alive;
    endfunction

    // Egress class of a packet that the branch charged elsewhere: a walk the
    // branch has not applied moved it, or it left before a walk the branch applied
    function void record_egress_move(utm_state st, utm_packet p, int old_class);
      class_move_t move;
      foreach (st.moves[i]) begin
        if (st.moves[i].id == p.id && st.moves[i].from == p.out_class && st.moves[i].to == old_class) begin
          st.moves.delete(i);
          return;
        end
      end
      move.id = p.id;
      move.from = old_class;
      move.to = p.out_class;
      move.version = st.version;
      for (int v = ingress.size() - 1; v > st.version; v--)
        if (ingress[v].queue_class[p.queue] == p.out_class) move.version = v;
      st.moves.push_back(move);
    endfunction

    // Write-one-to-clear of ERROR bits
    function void clear_errors(int mask);
      if (mask & (1 << ErrorCommitRefused)) refused_cleared = cycle;
      foreach (branches[b]) begin
        if (mask & (1 << ErrorLosslessDrop)) branches[b].lossless_drop = 0;
        if (mask & (1 << ErrorCommitRefused)) branches[b].commit_refused = 0;
        if (mask & (1 << ErrorLength)) begin
          branches[b].length_error_min = 0;
          branches[b].length_error_max = 0;
        end
      end
    endfunction

    function string summary();
      string text = $sformatf({"%0d decisions, %0d with several possible outcomes, %0d forks, %0d merged, ",
                               "at most %0d open, at most %0d run states in one scenario (limit %0d), ",
                               "%0d reads settled in windows, %0d of them exact"},
                              decisions, ambiguous, forks, merged, most_branches, worst_run_work, MaxRunWork,
                              probes, exact_reads);
      if (probes > 0) begin
        read_kind_e kind = kind.first();
        text = {text, " ("};
        forever begin
          text = {text, $sformatf("%s %0d", kind.name(), reads_by_kind.exists(kind) ? reads_by_kind[kind] : 0)};
          if (kind == kind.last()) break;
          text = {text, ", "};
          kind = kind.next();
        end
        text = {text, ")"};
      end
      return text;
    endfunction
  endclass

endpackage
