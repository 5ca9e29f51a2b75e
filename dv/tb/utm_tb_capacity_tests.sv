// Top-level tests of one queue holding the whole buffer and of resets one edge long
package utm_capacity_test_pkg;
  import utm_pkg::*;
  import utm_tb_pkg::*;
  import utm_env_pkg::*;
  import utm_test_pkg::*;

  localparam int TrafficResets = 4;

  class utm_capacity_tests;
    int low_edges;

    // Rising edges with rst_n low since the test began
    task count_low_edges(utm_env env);
      forever begin
        @(posedge env.ctrl.clk);
        if (env.ctrl.rst_n !== 1'b1) low_edges++;
      end
    endtask

    task short_reset(utm_env env, bit first_cycle);
      int edges_before = low_edges;
      env.reset(1, first_cycle);
      if (low_edges - edges_before != 1)
        fail($sformatf("a reset of one edge held rst_n low for %0d edges", low_edges - edges_before));
    endtask

    function int admitted_now(utm_env env);
      int count = 0;
      foreach (env.model.packets[i]) begin
        if (env.model.packets[i].epoch == env.model.epoch &&
            env.model.branches[0].status[i] == StAdmitted)
          count++;
      end
      return count;
    endfunction

    // Class 0 owns the whole buffer and queue 0 takes a one-cell packet into
    // every cell while the egress is paused
    task one_queue_full(utm_env env);
      utm_config cfg;
      env.watchdog = 400_000;
      env.reset();
      pause_all(env);
      cfg = env.shadow.copy();
      for (int k = 0; k < NumClasses; k++) begin
        cfg.klass[k].reserve  = 0;
        cfg.klass[k].headroom = 0;
      end
      cfg.klass[0].reserve = NumCells;
      env.configure(cfg);

      for (int i = 0; i < NumCells; i++) void'(env.packet(0, env.rng.range(MinLenBytes, CellBytes)));
      settle(env);
      if (admitted_now(env) != NumCells)
        fail($sformatf("the model admitted %0d of %0d one-cell packets into reserve %0d",
                       admitted_now(env), NumCells, NumCells));
      if (env.model.branches[0].queue_list[0].size() != NumCells)
        fail($sformatf("queue 0 holds %0d packets in the model", env.model.branches[0].queue_list[0].size()));
      env.check_registers(0);

      resume_all(env);
      env.wait_drained();
      if (env.mac.packets_out != NumCells)
        fail($sformatf("%0d packets left the block, %0d were queued", env.mac.packets_out, NumCells));
      check_delivery(env);
      env.check_registers();
    endtask

    // Pools that leave no shared space and no video reserve, so that video
    // arrivals are judged on pools far from the reset profile
    function utm_config tight_pools(utm_env env);
      utm_config cfg = env.shadow.copy();
      int left = NumCells - cfg.klass[AudioClass].reserve - cfg.klass[AudioClass].headroom;
      int lossy[$];
      for (int k = 0; k < AudioClass; k++) begin
        cfg.klass[k].reserve = 0;
        if (k != VideoClass) lossy.push_back(k);
      end

      // The class is drawn before the update, because Verilator evaluates
      // the index of a compound assignment twice
      while (left > 0) begin
        int k = lossy[env.rng.range(0, lossy.size() - 1)];
        int share = (left > 32) ? env.rng.range(1, left / 2) : left;
        cfg.klass[k].reserve += share;
        left -= share;
      end
      return cfg;
    endfunction

    // A reset of one edge from the random start state, then resets of one
    // edge in traffic, each after a pool COMMIT and with every port used in
    // the first cycle after it
    task reset_one_edge(utm_env env);
      int value;
      env.watchdog = 2_000_000;
      fork
        count_low_edges(env);
      join_none
      env.ingress.drive_in_reset = 1;
      short_reset(env, 0);
      env.read(RegStatus, value);
      if (value != 0) fail($sformatf("STATUS reads %h after a reset of one edge", value));
      env.check_registers();

      env.mac.ready_percent = 75;
      fork
        env.sweep_registers(Never, 1000);
      join_none
      random_traffic(env, 150);
      env.cycles(env.rng.range(1500, 3000));
      for (int round = 0; round < TrafficResets; round++) begin
        env.configure(tight_pools(env));
        random_traffic(env, 150);
        env.cycles(env.rng.range(1500, 4000));
        short_reset(env, 1);
        random_traffic(env, 150);
        env.cycles(env.rng.range(1500, 4000));
      end
      if (env.first_cycle_resets != TrafficResets)
        fail($sformatf("%0d resets checked the first cycle", env.first_cycle_resets));
      env.wait_drained();
      env.stop_sweep();
      check_delivery(env);
      env.check_registers();
    endtask
  endclass

  string capacity_names[$] = '{"one_queue_full", "reset_one_edge"};

  function automatic bit capacity_test_known(string name);
    foreach (capacity_names[i]) if (capacity_names[i] == name) return 1;
    return 0;
  endfunction

  task automatic run_capacity_test(utm_env env, string name);
    utm_capacity_tests tests = new();
    case (name)
      "one_queue_full": tests.one_queue_full(env);
      "reset_one_edge": tests.reset_one_edge(env);
      default: fail($sformatf("no test named %s", name));
    endcase
  endtask
endpackage
