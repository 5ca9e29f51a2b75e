// Active and shadow configuration agree after reset
module tb_reset_defaults;
  import utm_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned WatchdogCycles = 100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #1 clk = !clk;

  // The block with every input idle
  utm_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(1'b0),
      .s_axis_tready(),
      .s_axis_tdata ('0),
      .s_axis_tkeep ('0),
      .s_axis_tlast (1'b0),
      .s_axis_tuser ('0),
      .m_axis_tvalid(),
      .m_axis_tready(1'b1),
      .m_axis_tdata (),
      .m_axis_tkeep (),
      .m_axis_tlast (),
      .m_axis_tuser (),
      .pause_tx     (),
      .pause_rx     ('0),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        ('0),
      .pwdata       ('0),
      .pstrb        ('0),
      .pprot        ('0),
      .prdata       (),
      .pready       (),
      .pslverr      (),
      .irq          ()
  );

  task automatic expect_equal(string what, logic [63:0] active, logic [63:0] shadow);
    if (active !== shadow) begin
      $error("%s: active copy %h, shadow copy %h", what, active, shadow);
      errors++;
    end
  endtask

  // Ingress copies live in admission, egress copies beside the shadow in the registers
  task automatic compare_copies();
    for (int k = 0; k < NumClasses; k++) begin
      expect_equal($sformatf("class %0d pools", k), 64'(dut.u_admit.pool[k]),
                   64'(dut.u_regs.u_config.shadow_pool[k]));
      expect_equal($sformatf("class %0d scheduling", k), 64'(dut.cfg.class_sched[k]),
                   64'(dut.u_regs.u_config.shadow_sched[k]));
    end
    for (int q = 0; q < NumQueues; q++) begin
      expect_equal($sformatf("queue %0d class", q), 64'(dut.u_admit.queue_class[q]),
                   64'(dut.u_regs.u_config.shadow_map[q]));
      expect_equal($sformatf("queue %0d quantum", q), 64'(dut.cfg.queue_quantum[q]),
                   64'(dut.u_regs.u_config.shadow_quantum[q]));
    end
    expect_equal("port scheduling", 64'(dut.cfg.port), 64'(dut.u_regs.u_config.shadow_port));
  endtask

  initial begin
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #0.5 compare_copies();
    if (dut.cfg.ing_pending !== 1'b0 || dut.cfg.egr_pending !== 1'b0) begin
      $error("a COMMIT is pending after reset");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d copies differ", errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: the test did not end");
  end

endmodule
