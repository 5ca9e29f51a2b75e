// Top-level testbench of the traffic manager
module tb_top;
  import utm_pkg::*;
  import utm_tb_pkg::*;
  import utm_env_pkg::*;
  import utm_test_pkg::*;
  import utm_spec_test_pkg::*;
  import utm_link_test_pkg::*;
  import utm_capacity_test_pkg::*;
  import utm_progress_test_pkg::*;
  import utm_promise_test_pkg::*;

  logic clk;
  int reset_cycles;
  utm_env env;

  initial clk = 0;
  always #1 clk = ~clk;

  utm_axis_if #(.UserWidth(InUserWidth)) s_axis (clk);
  utm_axis_if #(.UserWidth(OutUserWidth)) m_axis (clk);
  utm_apb_if apb (clk);
  utm_ctrl_if ctrl (clk);

  utm_top dut (
      .clk          (clk),
      .rst_n        (ctrl.rst_n),
      .s_axis_tvalid(s_axis.tvalid),
      .s_axis_tready(s_axis.tready),
      .s_axis_tdata (s_axis.tdata),
      .s_axis_tkeep (s_axis.tkeep),
      .s_axis_tlast (s_axis.tlast),
      .s_axis_tuser (s_axis.tuser),
      .m_axis_tvalid(m_axis.tvalid),
      .m_axis_tready(m_axis.tready),
      .m_axis_tdata (m_axis.tdata),
      .m_axis_tkeep (m_axis.tkeep),
      .m_axis_tlast (m_axis.tlast),
      .m_axis_tuser (m_axis.tuser),
      .pause_tx     (ctrl.pause_tx),
      .pause_rx     (ctrl.pause_rx),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .paddr        (apb.paddr),
      .pwdata       (apb.pwdata),
      .pstrb        (apb.pstrb),
      .pprot        (apb.pprot),
      .prdata       (apb.prdata),
      .pready       (apb.pready),
      .pslverr      (apb.pslverr),
      .irq          (ctrl.irq)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // No port takes or offers a transfer in any cycle of a reset, and the
  // registered outputs are low from the cycle after its first edge
  always @(posedge clk) begin
    if (ctrl.rst_n !== 1'b1) begin
      if (s_axis.tready !== 1'b0 || m_axis.tvalid !== 1'b0 || apb.pready !== 1'b0 ||
          apb.pslverr !== 1'b0)
        fail($sformatf("reset cycle %0d: s_axis_tready %b, m_axis_tvalid %b, pready %b, pslverr %b",
                       reset_cycles + 1, s_axis.tready, m_axis.tvalid, apb.pready, apb.pslverr));
      if (reset_cycles > 0 && (ctrl.pause_tx !== 8'h00 || ctrl.irq !== 1'b0))
        fail($sformatf("reset cycle %0d: pause_tx %b, irq %b", reset_cycles + 1, ctrl.pause_tx,
                       ctrl.irq));
      reset_cycles <= reset_cycles + 1;
    end else begin
      reset_cycles <= 0;
      if ($isunknown({s_axis.tready, m_axis.tvalid, apb.pready, ctrl.pause_tx, ctrl.irq}))
        fail("a control output is unknown out of reset");
    end
  end

  function automatic void finish_test(string why);
    if (why != "") fail(why);
    env.report();
    if (error_count == 0) $display("TEST PASSED %s at cycle %0d", env.name, cycle);
    else $display("TEST FAILED %s with %0d errors at cycle %0d", env.name, error_count, cycle);
    $fflush();
    if (error_count != 0) $fatal(1, "test %s failed", env.name);
    $finish;
  endfunction

  initial begin
    string name;
    longint unsigned seed;
    ctrl.rst_n = 0;
    cycle = 0;
    if (!$value$plusargs("UTM_TEST=%s", name)) name = "smoke";
    seed = test_seed(name);
    void'($value$plusargs("UTM_ERROR_LIMIT=%d", error_limit));
    debug = $test$plusargs("UTM_DEBUG");
    void'($value$plusargs("UTM_SEED=%d", seed));
    env = new(name, seed, s_axis, m_axis, apb, ctrl);
    if (!known_test(name) && !spec_test_known(name) && !link_test_known(name) &&
        !capacity_test_known(name) && !progress_test_known(name) &&
        !promise_test_known(name)) begin
      finish_test($sformatf("no test named %s", name));
    end
    env.start();
    fork
      if (spec_test_known(name)) run_spec_test(env, name);
      else if (link_test_known(name)) run_link_test(env, name);
      else if (capacity_test_known(name)) run_capacity_test(env, name);
      else if (progress_test_known(name)) run_progress_test(env, name);
      else if (promise_test_known(name)) run_promise_test(env, name);
      else run_test(env, name);
      begin
        while (cycle < env.watchdog && error_count < error_limit) @(posedge clk);
      end
    join_any
    if (cycle >= env.watchdog) finish_test($sformatf("watchdog: no end after %0d cycles", env.watchdog));
    else finish_test("");
  end
endmodule
