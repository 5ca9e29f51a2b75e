// Tests of the lossless promise: the room rule of admission and the buffer check of COMMIT
package utm_promise_test_pkg;
  import utm_pkg::*;
  import utm_tb_pkg::*;
  import utm_env_pkg::*;

  // Sizes of the cases, from the block size. At the formal size the audio
  // class is class 1 and class 0 is the only other class.
  localparam int PromiseAudio = NumClasses - 1;
  localparam int PromiseQueues = NumQueues / NumClasses;
  localparam int AudioQueue = PromiseAudio * PromiseQueues;
  localparam int ThresholdMax = (1 << CountWidth) - 1;
  localparam int InitialReserve = 1;
  localparam int RaisedReserve = (NumCells > 64) ? 7 : 8;
  localparam int AudioCells = (NumCells > 64) ? 2 : 3;
  localparam int MovedCells = (NumCells > 64) ? 8 : 4;
  localparam int AlphaClass = (NumClasses > 2) ? 1 : 0;
  localparam int LowClass = (NumClasses > 2) ? 3 : 0;
  localparam int LowCells = (NumCells > 64) ? 40 : 4;
  localparam int RoomClass = NumClasses - 2;
  localparam int RoomReserve = 10;
  localparam int SlowRate = 1;

  string promise_names[$] = '{"lossless_promise"};

  function automatic bit promise_test_known(string name);
    foreach (promise_names[i]) if (promise_names[i] == name) return 1;
    return 0;
  endfunction

  function automatic int length_of_cells(utm_env env, int cells);
    return env.rng.range((cells - 1) * CellBytes + ((cells == 1) ? MinLenBytes : 1),
                         cells * CellBytes);
  endfunction

  function automatic int queue_of(int k, int i);
    return k * PromiseQueues + i % PromiseQueues;
  endfunction

  // Audio lossless with a small reserve and no headroom, every other class
  // lossy with no reserve and the largest alpha. XOFF lies above the buffer.
  function automatic utm_config promise_config(utm_env env, int reserve);
    utm_config cfg = env.shadow.copy();
    for (int k = 0; k < NumClasses; k++) begin
      cfg.klass[k].strict = 0;
      cfg.klass[k].shaped = 0;
      cfg.klass[k].early = 0;
      cfg.klass[k].lossless = 0;
      cfg.klass[k].pushout = 0;
      cfg.klass[k].alpha = AlphaMax;
      cfg.klass[k].reserve = 0;
      cfg.klass[k].headroom = 0;
      cfg.klass[k].xoff = 0;
      cfg.klass[k].xon = 0;
    end
    cfg.klass[PromiseAudio].strict = 1;
    cfg.klass[PromiseAudio].early = 1;
    cfg.klass[PromiseAudio].lossless = 1;
    cfg.klass[PromiseAudio].alpha = AlphaUnity;
    cfg.klass[PromiseAudio].reserve = reserve;
    cfg.klass[PromiseAudio].xoff = ThresholdMax;
    return cfg;
  endfunction

  // Nothing moves while the egress is paused, so the model is exact
  task automatic settle_quiet(utm_env env);
    env.wait_sent();
    env.cycles(200);
    env.model.flush(cycle);
  endtask

  function automatic int total_now(utm_env env);
    return env.model.branches[0].total();
  endfunction

  function automatic int occupancy_now(utm_env env, int k);
    return env.model.branches[0].occupancy[k];
  endfunction

  function automatic int free_space_now(utm_env env);
    return env.model.free_space(env.model.branches[0].occupancy, env.model.ingress_config());
  endfunction

  // Packets of one class into its queues in turn until admission refuses one.
  // Each batch asks for about half the shared space, so the fill ends in a
  // few rounds with one refused packet or a few.
  task automatic fill_class(utm_env env, int k, int cells, ref utm_packet sent[$]);
    bit refused = 0;
    int count = 0;
    while (!refused && error_count < error_limit) begin
      utm_packet batch[$];
      int size = free_space_now(env) / cells / 2;
      if (size < 1) size = 1;
      if (size > 128) size = 128;
      for (int i = 0; i < size; i++) begin
        batch.push_back(env.packet(queue_of(k, count++), length_of_cells(env, cells)));
      end
      settle_quiet(env);
      foreach (batch[i]) begin
        sent.push_back(batch[i]);
        if (!batch[i].admitted) refused = 1;
      end
    end
  endtask

  // Every lossy class below audio in turn, so that the classes filled last
  // hold few cells and their threshold lets the shared space run out
  task automatic fill_lossy(utm_env env, int cells, ref utm_packet sent[$], input int skip = -1);
    for (int k = 0; k < PromiseAudio; k++) if (k != skip) fill_class(env, k, cells, sent);
  endtask

  // The classes of mask leave until at least the given cells have returned
  task automatic drain_cells(utm_env env, logic [7:0] mask, int cells);
    int gone = 0;
    int seen[int];
    env.pause.value = ~mask;
    while (gone < cells && error_count < error_limit) begin
      env.cycles(1);
      foreach (env.model.packets[i]) begin
        utm_packet p = env.model.packets[i];
        if (p.epoch != env.model.epoch || !p.done || seen.exists(p.id)) continue;
        seen[p.id] = 1;
        gone += p.cells();
      end
    end
    env.pause.value = 8'hFF;
    env.cycles(40);
    settle_quiet(env);
  endtask

  function automatic string verdict_name(int verdict);
    string name = "refused";
    if (verdict == CommitApplied) name = "applied";
    return name;
  endfunction

  function automatic string outcome_name(utm_packet p);
    string name = "dropped";
    if (p.admitted) name = "admitted";
    return name;
  endfunction

  // Verdict on the last COMMIT, once every branch has passed it
  function automatic int last_verdict(utm_env env, int version);
    if (version < 0) return CommitApplied;
    return env.model.verdict_of(version);
  endfunction

  task automatic commit_verdict(utm_env env, utm_config cfg, output int verdict);
    int version;
    env.configure(cfg);
    version = env.model.commit_version;
    settle_quiet(env);
    verdict = last_verdict(env, version);
    if (verdict < 0) fail("the model holds several verdicts on a COMMIT with the egress paused");
  endtask

  task automatic finish_phase(utm_env env, utm_packet kept[$], string phase);
    env.pause.value = 8'h00;
    env.wait_drained();
    env.check_registers();
    foreach (kept[i])
      if (env.model.branches[0].status[kept[i].id] == StAdmitted && !kept[i].done)
        fail($sformatf("%s: %s was admitted but has not left", phase, kept[i].describe()));
    note($sformatf("%s: done", phase));
  endtask

  // The sequence of the case: audio lossless with a reserve of one, the other
  // classes filled with one-cell packets until refused, the audio reserve
  // raised, then an audio packet inside the raised reserve. The check of the
  // COMMIT decides whether the raise is applied, and the audio packet follows
  // the settings in use. Once enough cells have left, the same COMMIT is
  // written again, and audio then takes its whole reserve.
  task automatic raised_reserve(utm_env env);
    utm_config cfg;
    utm_packet sent[$];
    utm_packet audio[$];
    utm_packet first;
    int verdict;
    int value;
    env.reset();
    env.pause.value = 8'hFF;
    env.cycles(4);
    cfg = promise_config(env, InitialReserve);
    commit_verdict(env, cfg, verdict);
    fill_lossy(env, 1, sent);
    note($sformatf(
         "raised reserve: the fill holds %0d cells, F is %0d", total_now(env), free_space_now(env)
         ));
    if (total_now(env) + RaisedReserve <= NumCells || total_now(env) + AudioCells <= NumCells)
      fail($sformatf(
           "the fill left T at %0d, where the raise and the audio packet fit", total_now(env)));
    env.check_registers(0);

    // The raise and the audio packet
    cfg = env.shadow.copy();
    cfg.klass[PromiseAudio].reserve = RaisedReserve;
    commit_verdict(env, cfg, verdict);
    first = env.packet(AudioQueue, length_of_cells(env, AudioCells));
    audio.push_back(first);
    settle_quiet(env);
    env.check_registers(0);
    env.read(env.class_address(PromiseAudio, RegClassReserve), value);
    if (value != RaisedReserve)
      fail($sformatf("CLASS_RESERVE of audio reads %0d after the COMMIT", value));
    note($sformatf(
         "raised reserve: COMMIT %s, audio packet %s", verdict_name(verdict), outcome_name(first)));
    if (verdict == CommitApplied && !first.admitted)
      fail("the model drops an audio packet inside the reserve of an applied COMMIT");
    if (verdict != CommitApplied && (first.admitted || !env.model.branches[0].lossless_drop))
      fail("the model does not drop the audio packet over the kept reserve as a lossless drop");

    // Room for the raise, and the COMMIT again
    if (verdict != CommitApplied) begin
      drain_cells(env, 8'h01, total_now(env) - (NumCells - RaisedReserve));
      env.write(RegError, 1 << ErrorCommitRefused);
      env.model.clear_errors(1 << ErrorCommitRefused);
      commit_verdict(env, cfg, verdict);
      if (verdict != CommitApplied)
        fail($sformatf("the model refuses the raise with T at %0d", total_now(env)));
      first = env.packet(AudioQueue + 1, length_of_cells(env, AudioCells));
      audio.push_back(first);
      settle_quiet(env);
      if (!first.admitted) fail("the model drops the audio packet after the raise was applied");
    end

    // The other classes fill again, and audio still takes the rest of its reserve
    fill_lossy(env, 1, sent);
    env.check_registers(0);
    while (occupancy_now(
        env, PromiseAudio
    ) < RaisedReserve && error_count < error_limit) begin
      int cells = RaisedReserve - occupancy_now(env, PromiseAudio);
      utm_packet p = env.packet(
          AudioQueue + audio.size() % PromiseQueues,
          length_of_cells(
              env, (cells < AudioCells) ? cells : AudioCells)
      );
      audio.push_back(p);
      settle_quiet(env);
      if (!p.admitted) begin
        fail($sformatf("the model drops %s inside the audio reserve", p.describe()));
        break;
      end
    end
    audio.push_back(env.packet(AudioQueue, MinLenBytes));
    settle_quiet(env);
    if (audio[$].admitted) fail("the model admits audio over its reserve");
    env.check_registers(0);
    finish_phase(env, audio, "raised reserve");
  endtask

  // A lossy arrival inside its own reserve, while F is negative and the room
  // beside the audio promise is used up, is refused, and audio keeps its cell.
  // This needs a second lossy class beside the filled ones, so it runs only
  // where there are more than two classes.
  task automatic reserve_inside_room(utm_env env);
    utm_config cfg;
    utm_packet sent[$];
    utm_packet kept[$];
    utm_packet lossy;
    utm_packet audio;
    int verdict;
    if (NumClasses < 3) begin
      note({
           "room rule: skipped, because at two classes a lossy arrival inside its reserve ",
           "always finds room"
           });
      return;
    end
    env.reset();
    env.pause.value = 8'hFF;
    env.cycles(4);
    cfg = promise_config(env, InitialReserve);
    commit_verdict(env, cfg, verdict);
    fill_lossy(env, 1, sent, RoomClass);
    if (total_now(env) != NumCells - InitialReserve)
      fail($sformatf("the fill left T at %0d, not %0d", total_now(env), NumCells - InitialReserve));

    // A reserve for the empty class, which makes F negative
    cfg = env.shadow.copy();
    cfg.klass[RoomClass].reserve = RoomReserve;
    commit_verdict(env, cfg, verdict);
    if (verdict != CommitApplied) fail("the model refuses a lossy reserve that promises no cell");
    note($sformatf(
         "room rule: F is %0d, the room beside the promise %0d",
         free_space_now(
             env
         ),
         env.model.room(
             env.model.branches[0].occupancy, env.model.ingress_config()
         )
         ));

    lossy = env.packet(queue_of(RoomClass, 0), MinLenBytes);
    settle_quiet(env);
    audio = env.packet(AudioQueue, MinLenBytes);
    kept.push_back(audio);
    settle_quiet(env);
    env.check_registers(0);
    if (lossy.admitted)
      fail("the model admits the lossy arrival inside its reserve with no room beside the promise");
    if (!audio.admitted) fail("the model drops the audio arrival inside its reserve");
    env.require_cover("drop_reason_6");
    finish_phase(env, kept, "room rule");
  endtask

  // A COMMIT that the buffer check refuses leaves every field as it was: the
  // audio reserve, an alpha and a class shaper that would hold class 0 back
  task automatic refused_commit(utm_env env);
    utm_config cfg;
    utm_packet sent[$];
    utm_packet kept[$];
    utm_packet audio;
    utm_packet probe;
    int verdict;
    int value;
    longint deadline;
    bit waiting;
    env.reset();
    env.pause.value = 8'hFF;
    env.cycles(4);
    cfg = promise_config(env, InitialReserve);
    commit_verdict(env, cfg, verdict);
    fill_lossy(env, 1, sent);

    cfg = env.shadow.copy();
    cfg.klass[PromiseAudio].reserve = RaisedReserve;
    cfg.klass[AlphaClass].alpha = 0;
    cfg.klass[0].shaped = 1;
    cfg.klass[0].rate = SlowRate;
    cfg.klass[0].burst = 0;
    commit_verdict(env, cfg, verdict);
    if (verdict == CommitApplied)
      fail("the model applies a raise of the audio reserve over cells in use");
    env.read(RegStatus, value);
    if (value != 0) fail($sformatf("STATUS reads %h after the refused COMMIT", value));
    env.read(env.class_address(0, RegClassMode), value);
    if (value != cfg.mode_word(0))
      fail($sformatf("class 0 MODE reads %h, shadow %h", value, cfg.mode_word(0)));
    audio = env.packet(AudioQueue, length_of_cells(env, AudioCells));
    settle_quiet(env);
    env.check_registers(0);
    if (audio.admitted || !env.model.branches[0].lossless_drop)
      fail("the model does not drop the audio packet as a lossless drop over the kept reserve");

    // Class 0 leaves at the port's pace, not the shaper's
    env.pause.value = 8'hFE;
    deadline = cycle + ((NumCells > 64) ? 100_000 : 20_000);
    do begin
      env.cycles(100);
      waiting = 0;
      foreach (sent[i])
      if (env.model.branches[0].charged[sent[i].id] == 0 &&
            env.model.branches[0].status[sent[i].id] == StAdmitted && !sent[i].done)
        waiting = 1;
    end while (waiting && cycle < deadline && error_count < error_limit);
    if (waiting) fail("class 0 is held back, as by the shaper of the refused COMMIT");
    env.pause.value = 8'hFF;
    env.cycles(40);
    settle_quiet(env);

    // The alpha in use is the old one
    probe = env.packet(queue_of(AlphaClass, 1), MinLenBytes);
    kept.push_back(probe);
    settle_quiet(env);
    env.check_registers(0);
    if (!probe.admitted)
      fail($sformatf("the model drops the class %0d probe, as under the refused alpha", AlphaClass
           ));
    finish_phase(env, kept, "refused COMMIT");
  endtask

  // A map COMMIT that moves a queue with linked cells out of audio counts audio
  // at its in-flight cells, so with the buffer full it is refused, and once
  // that many cells have left it is applied and the walk moves the queue
  task automatic map_out_of_lossless(utm_env env);
    utm_config cfg;
    utm_packet sent[$];
    utm_packet moved[$];
    utm_packet audio;
    int verdict;
    env.reset();
    env.pause.value = 8'hFF;
    env.cycles(4);
    cfg = promise_config(env, MovedCells);
    commit_verdict(env, cfg, verdict);
    for (int i = 0; i < MovedCells / 2; i++)
      moved.push_back(env.packet(AudioQueue, length_of_cells(env, 2)));
    settle_quiet(env);
    fill_lossy(env, 1, sent);
    note($sformatf(
         "map out of audio: audio holds %0d cells, T is %0d",
         occupancy_now(
             env, PromiseAudio
         ),
         total_now(
             env
         )
         ));

    cfg = env.shadow.copy();
    cfg.queue_class[AudioQueue] = 0;
    commit_verdict(env, cfg, verdict);
    if (verdict == CommitApplied)
      fail("the model applies a map that moves audio's cells into a full buffer");
    audio = env.packet(AudioQueue, MinLenBytes);
    settle_quiet(env);
    env.check_registers(0);
    if (audio.admitted || !env.model.branches[0].lossless_drop)
      fail("the model does not drop the arrival of the queue kept in audio as a lossless drop");

    drain_cells(env, 8'h01, MovedCells);
    env.write(RegError, (1 << ErrorCommitRefused) | (1 << ErrorLosslessDrop));
    env.model.clear_errors((1 << ErrorCommitRefused) | (1 << ErrorLosslessDrop));
    commit_verdict(env, cfg, verdict);
    if (verdict != CommitApplied)
      fail($sformatf("the model refuses the map with T at %0d", total_now(env)));
    if (occupancy_now(env, PromiseAudio) != 0)
      fail($sformatf("audio holds %0d cells after the walk", occupancy_now(env, PromiseAudio)));
    for (int i = 0; i < MovedCells / 2; i++)
      moved.push_back(env.packet(AudioQueue + 1, length_of_cells(env, 2)));
    settle_quiet(env);
    env.check_registers(0);
    foreach (moved[i])
      if (i >= MovedCells / 2 && !moved[i].admitted)
        fail($sformatf(
             "the model drops %s inside the audio reserve after the walk", moved[i].describe()));
    finish_phase(env, moved, "map out of audio");
  endtask

  // A lossy class that holds cells made lossless, with its reserve one cell
  // over what the check allows and then exactly at it
  task automatic class_made_lossless(utm_env env);
    utm_config cfg;
    utm_packet sent[$];
    utm_packet kept[$];
    int verdict;
    int slack;
    int low;
    env.reset();
    env.pause.value = 8'hFF;
    env.cycles(4);

    // Audio over its promise, so that the reserves still fit the buffer at
    // the formal size, where the class made lossless is the only other one
    cfg = promise_config(env, AudioCells);
    commit_verdict(env, cfg, verdict);
    kept.push_back(env.packet(AudioQueue, length_of_cells(env, AudioCells)));
    settle_quiet(env);
    cfg = promise_config(env, InitialReserve);
    commit_verdict(env, cfg, verdict);
    for (int i = 0; i < LowCells / 4; i++)
      sent.push_back(env.packet(queue_of(LowClass, i), length_of_cells(env, 4)));
    settle_quiet(env);
    fill_lossy(env, 1, sent);
    drain_cells(env, (LowClass == 0) ? 8'h01 : 8'h03, 4);
    low   = occupancy_now(env, LowClass);
    slack = NumCells - total_now(env);
    note($sformatf(
         "class made lossless: class %0d holds %0d cells, %0d cells are free", LowClass, low, slack
         ));

    cfg = env.shadow.copy();
    cfg.klass[LowClass].lossless = 1;
    cfg.klass[LowClass].reserve = low + slack + 1;
    cfg.klass[LowClass].xoff = ThresholdMax;
    if (!cfg.fits()) fail("the reserves of the case do not fit the buffer");
    commit_verdict(env, cfg, verdict);
    if (verdict == CommitApplied) fail("the model applies a promise one cell over the buffer");
    env.write(RegError, 1 << ErrorCommitRefused);
    env.model.clear_errors(1 << ErrorCommitRefused);
    cfg.klass[LowClass].reserve = low + slack;
    commit_verdict(env, cfg, verdict);
    if (verdict != CommitApplied) fail("the model refuses a promise that fills the buffer exactly");

    for (int i = 0; i <= slack; i++) begin
      utm_packet p = env.packet(queue_of(LowClass, i), MinLenBytes);
      kept.push_back(p);
      settle_quiet(env);
      if (p.admitted != (i < slack))
        fail($sformatf(
             "the model gives %0d for %s with class %0d at %0d of its %0d cells",
             p.admitted,
             p.describe(),
             LowClass,
             occupancy_now(
                 env, LowClass
             ),
             low + slack
             ));
    end
    env.check_registers(0);
    finish_phase(env, kept, "class made lossless");
  endtask

  task automatic run_promise_test(utm_env env, string name);
    env.watchdog = (NumCells > 64) ? 3_000_000 : 400_000;
    case (name)
      "lossless_promise": begin
        raised_reserve(env);
        reserve_inside_room(env);
        refused_commit(env);
        map_out_of_lossless(env);
        class_made_lossless(env);
        env.require_cover("drop_reason_2");
      end
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask

endpackage
