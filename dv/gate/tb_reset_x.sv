// Reset of a netlist that starts with every register and memory unknown
module tb_reset_x;

  localparam int ResetCycles = 16;
  localparam int IdleCycles = 64;

  logic         clk;
  logic         rst_n;
  logic         s_axis_tvalid;
  logic         s_axis_tready;
  logic [127:0] s_axis_tdata;
  logic [ 15:0] s_axis_tkeep;
  logic         s_axis_tlast;
  logic [ 22:0] s_axis_tuser;
  logic         m_axis_tvalid;
  logic         m_axis_tready;
  logic [127:0] m_axis_tdata;
  logic [ 15:0] m_axis_tkeep;
  logic         m_axis_tlast;
  logic [  8:0] m_axis_tuser;
  logic [  7:0] pause_tx;
  logic [  7:0] pause_rx;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 11:0] paddr;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;
  int           errors;

  utm_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .pause_tx     (pause_tx),
      .pause_rx     (pause_rx),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Every control output, named for the report
  function automatic string unknown_controls();
    string names = "";
    if ($isunknown(s_axis_tready)) names = {names, " s_axis_tready"};
    if ($isunknown(m_axis_tvalid)) names = {names, " m_axis_tvalid"};
    if ($isunknown(m_axis_tlast)) names = {names, " m_axis_tlast"};
    if ($isunknown(pause_tx)) names = {names, " pause_tx"};
    if ($isunknown(pready)) names = {names, " pready"};
    if ($isunknown(pslverr)) names = {names, " pslverr"};
    if ($isunknown(irq)) names = {names, " irq"};
    return names;
  endfunction

  function automatic void check_known(int cycle);
    string names = unknown_controls();
    if (names != "") begin
      errors++;
      $error("cycle %0d after reset: unknown%s", cycle, names);
    end
  endfunction

  // In reset the handshake outputs are low, and the registered ones from the first edge on
  function automatic void check_reset(int cycle);
    if ({s_axis_tready, m_axis_tvalid, pready, pslverr, pause_tx, irq} !== '0) begin
      errors++;
      $error(
          "reset cycle %0d: s_axis_tready %b, m_axis_tvalid %b, pready %b, pslverr %b, pause_tx %b, irq %b",
          cycle, s_axis_tready, m_axis_tvalid, pready, pslverr, pause_tx, irq);
    end
  endfunction

  // Handshake inputs idle and data inputs unknown, which no control output may follow
  initial begin
    errors = 0;
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = 'x;
    s_axis_tkeep = 'x;
    s_axis_tlast = 'x;
    s_axis_tuser = 'x;
    m_axis_tready = 1'b1;
    pause_rx = 8'h00;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 'x;
    paddr = 'x;
    pwdata = 'x;
    pstrb = 'x;
    pprot = 'x;

    // The first edge in reset loads the registered outputs
    @(posedge clk);
    for (int cycle = 1; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      check_reset(cycle);
      @(posedge clk);
    end

    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < IdleCycles; cycle++) begin
      @(negedge clk);
      check_known(cycle);
    end

    if (errors == 0) $display("TEST PASSED reset from unknown state");
    else $display("TEST FAILED reset from unknown state with %0d errors", errors);
    $finish;
  end

endmodule
