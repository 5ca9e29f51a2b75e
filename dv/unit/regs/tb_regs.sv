// Unit testbench of the registers with an APB host
module tb_regs;
  import utm_pkg::*;

  // Software header, through DPI-C
  import "DPI-C" function int utm_header_count();
  import "DPI-C" function int unsigned utm_header_offset(int index);
  import "DPI-C" function int unsigned utm_header_reset(int index);
  import "DPI-C" function int unsigned utm_header_write_mask(int index);
  import "DPI-C" function int unsigned utm_header_size(int which);

  typedef enum int {
    ReadWrite,
    ReadOnly,
    WriteOnly,
    WriteOneClear
  } access_e;

  typedef struct {
    logic [11:0] addr;
    access_e access;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_entry_t;

  typedef struct {
    bit link;
    int link_queue;
    bit unlink;
    int unlink_queue;
    bit len_drop;
    int len_drop_queue;
    bit discard;
    int discard_queue;
    bit adm_drop;
    int adm_drop_queue;
    bit lossless_drop;
    bit mismatch;
  } events_t;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned ReadyBound = 3;

  // Address map and field masks, typed from the register tables
  localparam logic [11:0] IdAddr = 12'h000;
  localparam logic [11:0] StatusAddr = 12'h004;
  localparam logic [11:0] CommitAddr = 12'h008;
  localparam logic [11:0] ErrorAddr = 12'h00C;
  localparam logic [11:0] IrqEnableAddr = 12'h010;
  localparam logic [11:0] HwmClearAddr = 12'h014;
  localparam logic [11:0] PortCtrlAddr = 12'h018;
  localparam logic [11:0] PortRateAddr = 12'h01C;
  localparam logic [11:0] PortBurstAddr = 12'h020;
  localparam logic [11:0] PauseAddr = 12'h024;
  localparam logic [11:0] TotalOccupancyAddr = 12'h028;
  localparam logic [11:0] LengthErrorsAddr = 12'h02C;
  localparam logic [11:0] ClassMismatchAddr = 12'h030;
  localparam logic [31:0] IdValue = 32'h5554_4D01;
  localparam logic [31:0] CountMask = 32'((1 << CountWidth) - 1);
  localparam logic [31:0] ClassMapMask = 32'((1 << ClassWidth) - 1);
  localparam logic [31:0] ClassModeMask = 32'h0000_0F37;

  localparam int unsigned ErrorLosslessDrop = 0;
  localparam int unsigned ErrorCommitRefused = 1;
  localparam int unsigned ErrorLengthError = 2;

  // Counters preset through force, one at each end of the queue range
  localparam int unsigned PresetLow = 1;
  localparam int unsigned PresetHigh = NumQueues - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [PauseWidth-1:0] pause_tx = '0;
  logic [PauseWidth-1:0] pause_rx = '0;

  utm_cfg_if cfg ();
  utm_stat_if stat ();
  utm_qstate_if qstate ();
  utm_class_if cls ();

  utm_regs dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .irq     (irq),
      .cfg     (cfg.regs),
      .stat    (stat.regs),
      .qstate  (qstate.user),
      .cls     (cls.user),
      .pause_tx(pause_tx),
      .pause_rx(pause_rx)
  );

  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: no end after %0d cycles", WatchdogCycles);
    $display("TEST FAILED");
    $finish;
  end

  // Expected state
  int errors = 0;
  reg_entry_t regs[$];
  logic [31:0] model[logic [11:0]];
  logic [31:0] active_model[logic [11:0]];
  logic [StatWidth-1:0] enq_model[NumQueues];
  logic [StatWidth-1:0] drop_model[NumQueues];
  logic [StatWidth-1:0] push_model[NumQueues];
  logic [31:0] length_errors_model = '0;
  logic [31:0] class_mismatch_model = '0;
  logic [2:0] error_model = '0;
  int total_mark_model = 0;
  int class_mark_model[NumClasses];
  bit ing_pending_model = 1'b0;
  bit egr_pending_model = 1'b0;
  int last_setup_cycle;
  int last_done_cycle;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  function automatic logic [11:0] class_addr(int k, int offset);
    return 12'(32'h100 + 32'h20 * k + offset);
  endfunction

  function automatic logic [11:0] queue_addr(int q);
    return 12'(32'h200 + 4 * q);
  endfunction

  function automatic logic [11:0] counter_addr(int q, int offset);
    return 12'(32'h400 + 32'h20 * q + offset);
  endfunction

  function automatic logic [31:0] lane_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Class reset values from the class reset table
`ifdef UTM_SMALL
  localparam logic [31:0] AudioMode = 32'h615;
  localparam logic [31:0] AudioReserve = 32'd4;
  localparam logic [31:0] AudioHeadroom = 32'd4;
  localparam logic [31:0] AudioXoff = (32'd3 << 16) | 32'd4;
  localparam logic [31:0] DataReserve = 32'd1;
`else
  localparam logic [31:0] AudioMode = 32'h615;
  localparam logic [31:0] AudioReserve = 32'd512;
  localparam logic [31:0] AudioHeadroom = 32'd320;
  localparam logic [31:0] AudioXoff = (32'd448 << 16) | 32'd512;
  localparam logic [31:0] DataReserve = 32'd32;
`endif

  function automatic logic [31:0] class_mode_reset(int k);
    if (k == NumClasses - 1) return AudioMode;
    if (NumClasses == 8 && k == 6) return 32'h601;
    if (NumClasses == 8 && k == 5) return 32'h620;
    return 32'h600;
  endfunction

  function automatic logic [31:0] class_reset(int k, int offset);
    bit audio = k == NumClasses - 1;
    case (offset)
      'h00: return class_mode_reset(k);
      'h04: return audio ? AudioReserve : DataReserve;
      'h08: return audio ? AudioHeadroom : 32'd0;
      'h0C: return audio ? AudioXoff : 32'd0;
      'h10: return 32'd2048;
      'h14: return 32'h10_0000;
      'h18: return 32'd16384;
      default: return 32'd0;
    endcase
  endfunction

  function automatic logic [31:0] queue_reset(int q);
`ifdef UTM_SMALL
    return (32'd2048 << 16) | 32'(q >> 1);
`else
    return (32'd2048 << 16) | 32'(q >> 3);
`endif
  endfunction

  function automatic void add(logic [11:0] addr, access_e access, logic [31:0] reset,
                              logic [31:0] mask);
    reg_entry_t entry;
    entry.addr   = addr;
    entry.access = access;
    entry.reset  = reset;
    entry.mask   = mask;
    regs.push_back(entry);
  endfunction

  function automatic void build_map();
    add(IdAddr, ReadOnly, IdValue, '0);
    add(StatusAddr, ReadOnly, '0, '0);
    add(CommitAddr, WriteOnly, '0, '0);
    add(ErrorAddr, WriteOneClear, '0, '0);
    add(IrqEnableAddr, ReadWrite, '0, 32'h7);
    add(HwmClearAddr, WriteOnly, '0, '0);
    add(PortCtrlAddr, ReadWrite, 32'h0004_1400, 32'h001F_FF01);
    add(PortRateAddr, ReadWrite, 32'h0010_0000, 32'h001F_FFFF);
    add(PortBurstAddr, ReadWrite, '0, 32'h000F_FFFF);
    add(PauseAddr, ReadOnly, '0, '0);
    add(TotalOccupancyAddr, ReadOnly, '0, '0);
    add(LengthErrorsAddr, ReadOnly, '0, '0);
    add(ClassMismatchAddr, ReadOnly, '0, '0);
    for (int k = 0; k < NumClasses; k++) begin
      add(class_addr(k, 'h00), ReadWrite, class_reset(k, 'h00), ClassModeMask);
      add(class_addr(k, 'h04), ReadWrite, class_reset(k, 'h04), CountMask);
      add(class_addr(k, 'h08), ReadWrite, class_reset(k, 'h08), CountMask);
      add(class_addr(k, 'h0C), ReadWrite, class_reset(k, 'h0C), CountMask | (CountMask << 16));
      add(class_addr(k, 'h10), ReadWrite, class_reset(k, 'h10), 32'h0000_FFFF);
      add(class_addr(k, 'h14), ReadWrite, class_reset(k, 'h14), 32'h001F_FFFF);
      add(class_addr(k, 'h18), ReadWrite, class_reset(k, 'h18), 32'h000F_FFFF);
      add(class_addr(k, 'h1C), ReadOnly, '0, '0);
    end
    for (int q = 0; q < NumQueues; q++) begin
      add(queue_addr(q), ReadWrite, queue_reset(q), 32'hFFFF_0000 | ClassMapMask);
    end
    for (int q = 0; q < NumQueues; q++) begin
      for (int offset = 0; offset < 'h18; offset += 4) begin
        add(counter_addr(q, offset), ReadOnly, '0, '0);
      end
    end
  endfunction

  function automatic bit mapped(logic [11:0] addr);
    foreach (regs[i]) if (regs[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void reset_models();
    foreach (regs[i]) begin
      if (regs[i].access == ReadWrite) model[regs[i].addr] = regs[i].reset;
    end
    active_model = model;
    for (int q = 0; q < NumQueues; q++) begin
      enq_model[q]  = '0;
      drop_model[q] = '0;
      push_model[q] = '0;
    end
    length_errors_model = '0;
    class_mismatch_model = '0;
    error_model = '0;
    total_mark_model = 0;
    for (int k = 0; k < NumClasses; k++) class_mark_model[k] = 0;
    ing_pending_model = 1'b0;
    egr_pending_model = 1'b0;
  endfunction

  // Buffer need of the shadow, the sum that COMMIT checks
  function automatic int shadow_need();
    int need = 0;
    for (int k = 0; k < NumClasses; k++) begin
      need += int'(model[class_addr(k, 'h04)]);
      if (model[class_addr(k, 'h00)][4]) need += int'(model[class_addr(k, 'h08)]);
    end
    return need;
  endfunction

  // Port side stimulus
  task automatic present(events_t e);
    stat.len_drop = e.len_drop;
    stat.len_drop_queue = queue_t'(e.len_drop_queue);
    stat.discard = e.discard;
    stat.discard_queue = queue_t'(e.discard_queue);
    stat.adm_drop = e.adm_drop;
    stat.adm_drop_queue = queue_t'(e.adm_drop_queue);
    stat.lossless_drop = e.lossless_drop;
    stat.mismatch = e.mismatch;
    qstate.link_done = e.link;
    qstate.link_queue = queue_t'(e.link_queue);
    qstate.unlink_done = e.unlink;
    qstate.unlink_queue = queue_t'(e.unlink_queue);
    if (e.link) enq_model[e.link_queue]++;
    if (e.unlink) push_model[e.unlink_queue]++;
    if (e.len_drop) drop_model[e.len_drop_queue]++;
    if (e.discard) drop_model[e.discard_queue]++;
    if (e.adm_drop) drop_model[e.adm_drop_queue]++;
    length_errors_model += 32'(e.len_drop) + 32'(e.discard);
    class_mismatch_model += 32'(e.mismatch);
    if (e.lossless_drop) error_model[ErrorLosslessDrop] = 1'b1;
    if (e.len_drop || e.discard) error_model[ErrorLengthError] = 1'b1;
  endtask

  function automatic events_t no_events();
    events_t e;
    e = '{default: 0};
    return e;
  endfunction

  function automatic events_t random_events();
    events_t e;
    e.link = $urandom_range(1, 0) == 1;
    e.link_queue = $urandom_range(NumQueues - 1);
    e.unlink = $urandom_range(3, 0) == 0;
    e.unlink_queue = $urandom_range(NumQueues - 1);
    e.len_drop = $urandom_range(3, 0) == 0;
    e.len_drop_queue = $urandom_range(NumQueues - 1);
    e.discard = $urandom_range(3, 0) == 0;
    e.discard_queue = $urandom_range(NumQueues - 1);
    e.adm_drop = $urandom_range(1, 0) == 1;
    e.adm_drop_queue = $urandom_range(NumQueues - 1);
    e.lossless_drop = 1'b0;
    e.mismatch = $urandom_range(3, 0) == 0;
    return e;
  endfunction

  // APB host: called and returns at a falling edge, and leaves the bus idle
  // unless the caller starts the next access at once.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waited;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'b0;
    pprot = 3'($urandom);
    last_setup_cycle = cycle;
    check(!pready && !pslverr, $sformatf("PREADY or PSLVERR high in the setup of 0x%03h", addr));
    @(negedge clk);
    penable = 1'b1;
    waited  = 1;
    while (!pready) begin
      check(!pslverr, $sformatf("PSLVERR without PREADY at 0x%03h", addr));
      if (waited >= ReadyBound) begin
        check(1'b0, $sformatf("access to 0x%03h not ended %0d cycles after setup", addr, ReadyBound
              ));
        break;
      end
      @(negedge clk);
      waited++;
    end
    last_done_cycle = cycle;
    rdata = prdata;
    err = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, strb, rdata, err);
    check(!err, $sformatf("write to 0x%03h ended with PSLVERR", addr));
    if (model.exists(addr)) begin
      foreach (regs[i]) begin
        if (regs[i].addr == addr) begin
          model[addr] = ((model[addr] & ~lane_mask(strb)) | (data & lane_mask(strb))) &
              regs[i].mask;
        end
      end
    end
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    apb(1'b0, addr, '0, '0, rdata, err);
    check(!err, $sformatf("read of 0x%03h ended with PSLVERR", addr));
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] rdata;
    read_reg(addr, rdata);
    check(rdata === expected, $sformatf(
          "%s: 0x%03h read 0x%08h, expected 0x%08h", what, addr, rdata, expected));
  endtask

  task automatic commit();
    logic [31:0] rdata;
    bit err;
    bit refused;
    refused = shadow_need() > NumCells;
    apb(1'b1, CommitAddr, 32'h1, 4'hF, rdata, err);
    check(!err, "COMMIT ended with PSLVERR");
    if (refused) error_model[ErrorCommitRefused] = 1'b1;
    else ing_pending_model = 1'b1;
  endtask

  // Strobes of admission and the scheduler, one cycle each from a falling
  // edge. The egress side becomes pending only once admission has walked the map.
  task automatic strobe_refused();
    @(negedge clk);
    cfg.ing_refused = 1'b1;
    @(negedge clk);
    cfg.ing_refused = 1'b0;
    ing_pending_model = 1'b0;
    error_model[ErrorCommitRefused] = 1'b1;
  endtask

  task automatic strobe_applied(bit egress = 1'b0);
    @(negedge clk);
    cfg.ing_applied = 1'b1;
    cfg.egr_apply   = egress;
    @(negedge clk);
    cfg.ing_applied = 1'b0;
    cfg.egr_apply = 1'b0;
    ing_pending_model = 1'b0;
    if (egress && egr_pending_model) apply_egress_model();
    egr_pending_model = 1'b1;
  endtask

  task automatic strobe_egress();
    @(negedge clk);
    cfg.egr_apply = 1'b1;
    @(negedge clk);
    cfg.egr_apply = 1'b0;
    if (egr_pending_model) apply_egress_model();
    egr_pending_model = 1'b0;
  endtask

  task automatic expect_status(string what);
    logic [2:0] expected;
    expected = {egr_pending_model, ing_pending_model, ing_pending_model | egr_pending_model};
    expect_reg(StatusAddr, 32'(expected), what);
    check(cfg.ing_pending == ing_pending_model && cfg.egr_pending == egr_pending_model, $sformatf(
          "%s: pending outputs %b %b", what, cfg.ing_pending, cfg.egr_pending));
  endtask

  // Every RW register against the model
  task automatic expect_all_rw(string what);
    foreach (regs[i]) begin
      if (regs[i].access == ReadWrite) expect_reg(regs[i].addr, model[regs[i].addr], what);
    end
  endtask

  // Configuration outputs against the model
  function automatic void check_cfg_outputs(string what);
    for (int k = 0; k < NumClasses; k++) begin
      logic [31:0] mode = model[class_addr(k, 'h00)];
      logic [31:0] xoff = model[class_addr(k, 'h0C)];
      logic [31:0] active_mode = active_model[class_addr(k, 'h00)];
      check(
          cfg.shadow_pool[k].lossless == mode[4] && cfg.shadow_pool[k].pushout == mode[5]
            && cfg.shadow_pool[k].alpha == mode[11:8]
            && 32'(cfg.shadow_pool[k].reserve) == model[class_addr(
          k, 'h04)] && 32'(cfg.shadow_pool[k].headroom) == model[class_addr(k, 'h08
          )] && 32'(cfg.shadow_pool[k].xoff) == (xoff & CountMask) &&
              32'(cfg.shadow_pool[k].xon) == ((xoff >> 16) & CountMask),
          $sformatf("%s: shadow pool of class %0d", what, k));
      check(
          cfg.class_sched[k].strict == active_mode[0]
            && cfg.class_sched[k].shaped == active_mode[1]
            && cfg.class_sched[k].port_early == active_mode[2]
            && 32'(cfg.class_sched[k].quantum) == active_model[class_addr(
          k, 'h10)] && 32'(cfg.class_sched[k].rate) == active_model[class_addr(k, 'h14
          )] && 32'(cfg.class_sched[k].burst) == active_model[class_addr(k, 'h18)], $sformatf(
          "%s: active schedule of class %0d", what, k));
    end
    for (int q = 0; q < NumQueues; q++) begin
      check(32'(cfg.shadow_map[q]) == (model[queue_addr(q)] & ClassMapMask), $sformatf(
            "%s: shadow map of queue %0d", what, q));
      check(32'(cfg.queue_quantum[q]) == active_model[queue_addr(q)] >> 16, $sformatf(
            "%s: active quantum of queue %0d", what, q));
    end
    check(
        cfg.port.shaped == active_model[PortCtrlAddr][0]
          && 32'(cfg.port.overhead) == ((active_model[PortCtrlAddr] >> 8) & 32'hFF)
          && 32'(cfg.port.lookahead) == ((active_model[PortCtrlAddr] >> 16) & 32'h1F)
          && 32'(cfg.port.rate) == active_model[PortRateAddr]
          && 32'(cfg.port.burst) == active_model[PortBurstAddr],
        $sformatf("%s: active port", what));
  endfunction

  function automatic void apply_egress_model();
    for (int k = 0; k < NumClasses; k++) begin
      for (int offset = 0; offset < 'h1C; offset += 4) begin
        active_model[class_addr(k, offset)] = model[class_addr(k, offset)];
      end
    end
    for (int q = 0; q < NumQueues; q++) active_model[queue_addr(q)] = model[queue_addr(q)];
    active_model[PortCtrlAddr]  = model[PortCtrlAddr];
    active_model[PortRateAddr]  = model[PortRateAddr];
    active_model[PortBurstAddr] = model[PortBurstAddr];
  endfunction

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    present(no_events());
    reset_models();
    repeat (cycles) begin
      @(negedge clk);
      check(!pready && !pslverr && !irq, "PREADY, PSLVERR or IRQ high in reset");
    end
  endtask

  // Reset, and an access in the first cycle after it
  task automatic test_first_access();
    logic [31:0] rdata;
    bit err;
    reset_dut(4);
    rst_n = 1'b1;
    apb(1'b0, IdAddr, '0, '0, rdata, err);
    check(!err && rdata == IdValue, $sformatf("first access after reset read 0x%08h", rdata));
    reset_dut(2);
    rst_n = 1'b1;
    write_reg(PortBurstAddr, 32'h0001_2345);
    expect_reg(PortBurstAddr, 32'h0001_2345, "write in the first cycle after reset");
    reset_dut(2);
    rst_n = 1'b1;
  endtask

  task automatic test_reset_values();
    foreach (regs[i]) expect_reg(regs[i].addr, regs[i].reset, "reset value");
    check_cfg_outputs("reset");
  endtask

  // The software header against the register tables and the RTL decode
  task automatic test_header();
    logic [31:0] rdata;
    bit err;
    int count;
    count = utm_header_count();
    check(utm_header_size(0) == NumCells && utm_header_size(1) == NumQueues && utm_header_size(2
          ) == NumClasses, "header sizes differ from the package");
    check(count == regs.size(), $sformatf(
          "header lists %0d registers, tables %0d", count, regs.size()));
    for (int i = 0; i < count; i++) begin
      logic [11:0] addr = 12'(utm_header_offset(i));
      bit found = 1'b0;
      foreach (regs[j]) begin
        if (regs[j].addr == addr) begin
          found = 1'b1;
          check(utm_header_reset(i) == regs[j].reset, $sformatf(
                "header reset of 0x%03h is 0x%08h, table 0x%08h",
                addr,
                utm_header_reset(
                    i
                ),
                regs[j].reset
                ));
          check(utm_header_write_mask(i) == regs[j].mask, $sformatf(
                "header fields of 0x%03h are 0x%08h, table 0x%08h",
                addr,
                utm_header_write_mask(
                    i
                ),
                regs[j].mask
                ));
        end
      end
      check(found, $sformatf("header offset 0x%03h is not in the tables", addr));
      apb(1'b0, addr, '0, '0, rdata, err);
      check(!err, $sformatf("header offset 0x%03h ended with PSLVERR", addr));
      check(
          rdata == utm_header_reset(i), $sformatf(
          "header offset 0x%03h read 0x%08h, header reset 0x%08h", addr, rdata, utm_header_reset(i)
          ));
      if (utm_header_write_mask(i) != 0) begin
        write_reg(addr, 32'hFFFF_FFFF);
        expect_reg(addr, utm_header_write_mask(i), "header field mask");
        write_reg(addr, utm_header_reset(i));
      end
    end
  endtask

  // RW fields, reserved bits and byte lanes
  task automatic test_read_write();
    foreach (regs[i]) begin
      logic [11:0] addr = regs[i].addr;
      logic [31:0] value;
      if (regs[i].access != ReadWrite) continue;
      write_reg(addr, 32'hFFFF_FFFF);
      expect_reg(addr, regs[i].mask, "all ones");
      write_reg(addr, 32'h0);
      expect_reg(addr, 32'h0, "all zeros");
      value = $urandom;
      write_reg(addr, value);
      expect_reg(addr, model[addr], "random value");
      for (int lane = 0; lane < 4; lane++) begin
        write_reg(addr, $urandom, 4'(1 << lane));
        expect_reg(addr, model[addr], $sformatf("byte lane %0d", lane));
      end
      write_reg(addr, $urandom, 4'b0);
      expect_reg(addr, model[addr], "no byte lane");
      write_reg(addr, $urandom, 4'($urandom));
      expect_reg(addr, model[addr], "random byte lanes");
      check_cfg_outputs($sformatf("after writes to 0x%03h", addr));
    end
    expect_all_rw("after every write");
    foreach (regs[i]) begin
      if (regs[i].access == ReadWrite) write_reg(regs[i].addr, regs[i].reset);
    end
    expect_all_rw("restored");
  endtask

  // Read-only writes and unmapped addresses
  task automatic test_errors();
    logic [31:0] rdata;
    bit err;
    foreach (regs[i]) begin
      if (regs[i].access != ReadOnly) continue;
      apb(1'b1, regs[i].addr, 32'hFFFF_FFFF, 4'hF, rdata, err);
      check(err, $sformatf("write to read-only 0x%03h ended without PSLVERR", regs[i].addr));
      expect_reg(regs[i].addr, regs[i].reset, "read-only after a write");
    end
    for (int addr = 0; addr < 4096; addr += 4) begin
      if (mapped(12'(addr))) continue;
      apb(1'b0, 12'(addr), '0, '0, rdata, err);
      check(err && rdata == 0, $sformatf("read of unmapped 0x%03h gave %b 0x%08h", addr, err, rdata
            ));
      apb(1'b1, 12'(addr), 32'hFFFF_FFFF, 4'hF, rdata, err);
      check(err, $sformatf("write to unmapped 0x%03h ended without PSLVERR", addr));
    end
    for (int offset = 1; offset < 4; offset++) begin
      apb(1'b1, PortBurstAddr + 12'(offset), 32'hFFFF_FFFF, 4'hF, rdata, err);
      check(err, $sformatf(
            "unaligned write to 0x%03h ended without PSLVERR", PortBurstAddr + 12'(offset)));
    end
    expect_all_rw("after unmapped writes");
    expect_status("after unmapped writes");
    expect_reg(ErrorAddr, 32'(error_model), "ERROR after unmapped writes");
    check_cfg_outputs("after unmapped writes");
    // Reads of write-only registers return zero without error
    expect_reg(CommitAddr, 32'h0, "COMMIT read");
    expect_reg(HwmClearAddr, 32'h0, "HWM_CLEAR read");
  endtask

  // Commit check, pending flags and the egress apply
  task automatic test_commit();
    int need;
    int spare;
    logic [31:0] old_reserve;

    // Exactly full is accepted, and the egress side waits for admission's check
    need = shadow_need();
    old_reserve = model[class_addr(0, 'h04)];
    spare = NumCells - need;
    write_reg(class_addr(0, 'h04), old_reserve + 32'(spare));
    check(shadow_need() == NumCells, "reserve sum not at the buffer size");
    write_reg(PortBurstAddr, 32'h0000_1234);
    commit();
    expect_status("COMMIT of a full buffer");
    expect_reg(ErrorAddr, 32'(error_model), "no refusal at the buffer size");
    strobe_egress();
    check_cfg_outputs("apply strobe before the walk's end");
    expect_status("apply strobe before the walk's end");
    strobe_applied(1'b1);
    check_cfg_outputs("apply strobe with the walk's end");
    expect_status("walk ended");
    strobe_egress();
    check_cfg_outputs("applied");
    expect_status("applied");

    // One cell over is refused, right after the write
    write_reg(class_addr(0, 'h04), old_reserve + 32'(spare) + 1);
    commit();
    check(error_model[ErrorCommitRefused], "model did not refuse");
    expect_reg(ErrorAddr, 32'(error_model), "refused COMMIT");
    expect_status("refused COMMIT");
    strobe_egress();
    check_cfg_outputs("apply strobe after a refusal");
    write_reg(ErrorAddr, 32'h1 << ErrorCommitRefused);
    error_model[ErrorCommitRefused] = 1'b0;

    // Headroom counts only for lossless classes
    write_reg(class_addr(0, 'h04), old_reserve);
    write_reg(class_addr(0, 'h08), NumCells);
    write_reg(class_addr(0, 'h00), model[class_addr(0, 'h00)] & ~32'h10);
    commit();
    check(!error_model[ErrorCommitRefused], "model refused a lossy headroom");
    expect_reg(ErrorAddr, 32'(error_model), "lossy headroom not counted");
    write_reg(class_addr(0, 'h00), model[class_addr(0, 'h00)] | 32'h10);
    commit();
    check(error_model[ErrorCommitRefused], "model accepted a lossless headroom");
    expect_reg(ErrorAddr, 32'(error_model), "lossless headroom counted");
    expect_status("pending kept by a refusal");
    write_reg(ErrorAddr, 32'h1 << ErrorCommitRefused);
    error_model[ErrorCommitRefused] = 1'b0;
    write_reg(class_addr(0, 'h00), class_reset(0, 'h00));
    write_reg(class_addr(0, 'h08), class_reset(0, 'h08));
    strobe_applied();
    strobe_egress();
    expect_status("lossy headroom applied");

    // Ingress first, then egress, with a merged COMMIT
    write_reg(class_addr(NumClasses - 1, 'h10), 32'h1234);
    write_reg(class_addr(0, 'h14), 32'h1_5555);
    write_reg(class_addr(0, 'h00), 32'h0000_0507);
    write_reg(queue_addr(NumQueues - 1), 32'h0321_0000);
    write_reg(PortCtrlAddr, 32'h0019_3301);
    write_reg(PortRateAddr, 32'h0000_0720);
    write_reg(PortBurstAddr, 32'h0000_2400);
    check_cfg_outputs("shadow written, not applied");
    commit();
    commit();
    expect_status("merged COMMIT");
    strobe_applied();
    expect_status("ingress applied");
    check_cfg_outputs("ingress applied");
    strobe_egress();
    check_cfg_outputs("egress applied");
    expect_status("both applied");

    // A strobe with nothing pending loads nothing
    write_reg(PortRateAddr, 32'h0000_0999);
    strobe_egress();
    check_cfg_outputs("strobe without COMMIT");

    // Refused by admission's check: no field on either side, the error bit
    // and its interrupt, and nothing pending
    write_reg(IrqEnableAddr, 32'h1 << ErrorCommitRefused);
    write_reg(class_addr(0, 'h18), 32'h0000_3333);
    commit();
    expect_status("COMMIT waiting for its check");
    strobe_refused();
    expect_status("refused by the check");
    expect_reg(ErrorAddr, 32'(error_model), "refused by the check");
    check(irq, "IRQ low after a refusal by the check");
    strobe_egress();
    check_cfg_outputs("apply strobe after a refusal by the check");
    expect_all_rw("shadow after a refusal by the check");
    write_reg(ErrorAddr, 32'h1 << ErrorCommitRefused);
    error_model[ErrorCommitRefused] = 1'b0;
    write_reg(IrqEnableAddr, 32'h0);
    @(negedge clk);
    check(!irq, "IRQ high after the refusal was cleared");

    // A COMMIT in the cycle that ends a pending one starts a new one
    test_commit_at_end(1'b1);
    test_commit_at_end(1'b0);

    // Back to the reset profile
    foreach (regs[i]) begin
      if (regs[i].access == ReadWrite) write_reg(regs[i].addr, regs[i].reset);
    end
    commit();
    strobe_applied();
    strobe_egress();
    expect_status("reset profile applied");
    check_cfg_outputs("reset profile applied");
  endtask

  // Cycles from the setup of a COMMIT write to the cycle whose edge raises
  // the ingress pending flag
  task automatic measure_commit_offset(output int offset);
    logic [31:0] rdata;
    bit err;
    int setup = cycle;
    bit done = 1'b0;
    offset = -1;
    fork
      begin
        apb(1'b1, CommitAddr, 32'h1, 4'hF, rdata, err);
        check(!err, "COMMIT ended with PSLVERR");
        done = 1'b1;
      end
      while (!done) begin
        @(negedge clk);
        if (offset < 0 && cfg.ing_pending) offset = cycle - 1 - setup;
      end
    join
    ing_pending_model = 1'b1;
    check(offset >= 0, "COMMIT never raised the ingress pending flag");
  endtask

  // The refusal or the walk's end of a pending COMMIT in the cycle in which
  // the next COMMIT takes effect. The next one stays pending and is checked
  // on its own.
  task automatic test_commit_at_end(bit refuse);
    logic [31:0] rdata;
    bit err;
    int offset;
    int setup;
    bit done = 1'b0;
    measure_commit_offset(offset);
    write_reg(PortBurstAddr, refuse ? 32'h0000_0444 : 32'h0000_0555);
    setup = cycle;
    fork
      begin
        apb(1'b1, CommitAddr, 32'h1, 4'hF, rdata, err);
        check(!err, "COMMIT ended with PSLVERR");
        done = 1'b1;
      end
      while (!done) begin
        cfg.ing_refused = refuse && cycle - setup == offset;
        cfg.ing_applied = !refuse && cycle - setup == offset;
        @(negedge clk);
      end
    join
    cfg.ing_refused = 1'b0;
    cfg.ing_applied = 1'b0;
    if (refuse) error_model[ErrorCommitRefused] = 1'b1;
    else egr_pending_model = 1'b1;
    expect_status($sformatf("COMMIT in the cycle of %s", refuse ? "a refusal" : "a walk's end"));
    expect_reg(ErrorAddr, 32'(error_model), "COMMIT in the cycle that ends a pending one");
    strobe_applied();
    strobe_egress();
    check_cfg_outputs("the next COMMIT applied");
    expect_status("the next COMMIT applied");
    write_reg(ErrorAddr, 32'h1 << ErrorCommitRefused);
    error_model[ErrorCommitRefused] = 1'b0;
  endtask

  task automatic read_counter(int q, int kind, output logic [StatWidth-1:0] value);
    logic [31:0] low;
    logic [31:0] high;
    read_reg(counter_addr(q, 8 * kind), low);
    read_reg(counter_addr(q, 8 * kind + 4), high);
    check(high[31:8] == 0, "HI word has bits above 7:0");
    value = {high[7:0], low};
  endtask

  task automatic expect_counters(string what);
    logic [StatWidth-1:0] value;
    for (int q = 0; q < NumQueues; q++) begin
      read_counter(q, 0, value);
      check(value == enq_model[q], $sformatf(
            "%s: ENQ of queue %0d is %0h, expected %0h", what, q, value, enq_model[q]));
      read_counter(q, 1, value);
      check(value == drop_model[q], $sformatf(
            "%s: DROP of queue %0d is %0h, expected %0h", what, q, value, drop_model[q]));
      read_counter(q, 2, value);
      check(value == push_model[q], $sformatf(
            "%s: PUSH of queue %0d is %0h, expected %0h", what, q, value, push_model[q]));
    end
    expect_reg(LengthErrorsAddr, length_errors_model, what);
    expect_reg(ClassMismatchAddr, class_mismatch_model, what);
  endtask

  // Sets one counter through force, at a falling edge, with no event on it.
  // The jump is no increment, so the counter checkers are killed over it.
  logic [StatWidth-1:0] preset_value;

  task automatic preset_counter(bit high_queue, int kind, logic [StatWidth-1:0] value);
    $assertkill;
    preset_value = value;
    if (!high_queue) begin
      case (kind)
        0: begin
          force dut.u_counters.g_queue[PresetLow].u_enq.low = preset_value[19:0];
          force dut.u_counters.g_queue[PresetLow].u_enq.high = preset_value[39:20];
        end
        1: begin
          force dut.u_counters.g_queue[PresetLow].u_drop.low = preset_value[19:0];
          force dut.u_counters.g_queue[PresetLow].u_drop.high = preset_value[39:20];
        end
        default: begin
          force dut.u_counters.g_queue[PresetLow].u_push.low = preset_value[19:0];
          force dut.u_counters.g_queue[PresetLow].u_push.high = preset_value[39:20];
        end
      endcase
    end else begin
      case (kind)
        0: begin
          force dut.u_counters.g_queue[PresetHigh].u_enq.low = preset_value[19:0];
          force dut.u_counters.g_queue[PresetHigh].u_enq.high = preset_value[39:20];
        end
        1: begin
          force dut.u_counters.g_queue[PresetHigh].u_drop.low = preset_value[19:0];
          force dut.u_counters.g_queue[PresetHigh].u_drop.high = preset_value[39:20];
        end
        default: begin
          force dut.u_counters.g_queue[PresetHigh].u_push.low = preset_value[19:0];
          force dut.u_counters.g_queue[PresetHigh].u_push.high = preset_value[39:20];
        end
      endcase
    end
    @(negedge clk);
    release dut.u_counters.g_queue[PresetLow].u_enq.low;
    release dut.u_counters.g_queue[PresetLow].u_drop.low;
    release dut.u_counters.g_queue[PresetLow].u_push.low;
    release dut.u_counters.g_queue[PresetLow].u_enq.high;
    release dut.u_counters.g_queue[PresetLow].u_drop.high;
    release dut.u_counters.g_queue[PresetLow].u_push.high;
    release dut.u_counters.g_queue[PresetHigh].u_enq.low;
    release dut.u_counters.g_queue[PresetHigh].u_drop.low;
    release dut.u_counters.g_queue[PresetHigh].u_push.low;
    release dut.u_counters.g_queue[PresetHigh].u_enq.high;
    release dut.u_counters.g_queue[PresetHigh].u_drop.high;
    release dut.u_counters.g_queue[PresetHigh].u_push.high;
    case (kind)
      0: enq_model[high_queue?PresetHigh : PresetLow] = value;
      1: drop_model[high_queue?PresetHigh : PresetLow] = value;
      default: push_model[high_queue?PresetHigh : PresetLow] = value;
    endcase
    @(negedge clk);
    $asserton;
  endtask

  task automatic test_counters();
    events_t e;
    logic [31:0] low;
    logic [31:0] high;

    // Every kind in one cycle on one queue
    e = no_events();
    e.link = 1'b1;
    e.link_queue = 2;
    e.unlink = 1'b1;
    e.unlink_queue = 2;
    e.len_drop = 1'b1;
    e.len_drop_queue = 2;
    e.discard = 1'b1;
    e.discard_queue = 2;
    e.adm_drop = 1'b1;
    e.adm_drop_queue = 2;
    e.mismatch = 1'b1;
    present(e);
    @(negedge clk);
    present(no_events());
    check(enq_model[2] == 1 && drop_model[2] == 3 && push_model[2] == 1, "model of one cycle");
    expect_counters("all kinds in one cycle");

    // Random traffic, read when quiet
    repeat (3000) begin
      present(random_events());
      @(negedge clk);
    end
    present(no_events());
    expect_counters("random traffic");

    // Reads during traffic see every event before their access phase
    for (int n = 0; n < 200; n++) begin
      int q = $urandom_range(NumQueues - 1);
      int kind = $urandom_range(2);
      logic [StatWidth-1:0] seen[int];
      bit done = 1'b0;
      fork
        begin
          read_reg(counter_addr(q, 8 * kind), low);
          done = 1'b1;
        end
        begin
          while (!done) begin
            present(random_events());
            seen[cycle] = kind == 0 ? enq_model[q] : kind == 1 ? drop_model[q] : push_model[q];
            @(negedge clk);
          end
        end
      join
      present(no_events());
      // seen[c] holds the count including the events of cycle c
      check(low >= seen[last_setup_cycle][31:0] && low <= seen[last_done_cycle][31:0], $sformatf(
            "counter %0d of queue %0d read %0d outside %0d to %0d",
            kind,
            q,
            low,
            seen[last_setup_cycle][31:0],
            seen[last_done_cycle][31:0]
            ));
    end
    expect_counters("after reads under traffic");

    // Carry into the high half, with the event in the setup cycle of the read
    preset_counter(1'b0, 1, 40'h00_000F_FFFF);
    e = no_events();
    e.len_drop = 1'b1;
    e.len_drop_queue = PresetLow;
    e.discard = 1'b1;
    e.discard_queue = PresetLow;
    e.adm_drop = 1'b1;
    e.adm_drop_queue = PresetLow;
    present(e);
    fork
      read_reg(counter_addr(PresetLow, 8), low);
      begin
        @(negedge clk);
        present(no_events());
      end
    join
    check(low == 32'h0010_0002, $sformatf("DROP_LO across the carry read 0x%08h", low));
    expect_counters("carry into the high half");

    // Wrap at 40 bits
    preset_counter(1'b1, 0, 40'hFF_FFFF_FFFE);
    repeat (3) begin
      e = no_events();
      e.link = 1'b1;
      e.link_queue = PresetHigh;
      present(e);
      @(negedge clk);
    end
    present(no_events());
    check(enq_model[PresetHigh] == 1, "model did not wrap");
    expect_counters("wrap at 40 bits");

    // One holding register for every HI word
    preset_counter(1'b0, 0, 40'hA5_0000_1234);
    preset_counter(1'b1, 2, 40'h3C_8765_4321);
    read_reg(counter_addr(PresetLow, 0), low);
    check(low == 32'h0000_1234, "ENQ_LO after a preset");
    read_reg(counter_addr(PresetHigh, 'h10), low);
    check(low == 32'h8765_4321, "PUSH_LO after a preset");
    read_reg(counter_addr(PresetLow, 4), high);
    check(high == 32'h3C, $sformatf("ENQ_HI after PUSH_LO of another queue read 0x%08h", high));
    read_reg(counter_addr(0, 'h0C), high);
    check(high == 32'h3C, $sformatf("DROP_HI of queue 0 read 0x%08h", high));
    read_reg(counter_addr(PresetLow, 0), low);
    read_reg(counter_addr(PresetLow, 4), high);
    check(high == 32'hA5, $sformatf("ENQ_HI after its own LO read 0x%08h", high));
    expect_counters("after presets");
  endtask

  // Counter events of one kind on one queue
  function automatic events_t event_of(int kind, int q);
    events_t e = no_events();
    case (kind)
      0: begin
        e.link = 1'b1;
        e.link_queue = q;
      end
      1: begin
        e.adm_drop = 1'b1;
        e.adm_drop_queue = q;
      end
      default: begin
        e.unlink = 1'b1;
        e.unlink_queue = q;
      end
    endcase
    return e;
  endfunction

  function automatic logic [StatWidth-1:0] model_count(int kind, int q);
    return kind == 0 ? enq_model[q] : kind == 1 ? drop_model[q] : push_model[q];
  endfunction

  // The low word wrapping past 2^32, and the high word latched by the low
  // read. The counter starts near the wrap through the preset, because 2^32
  // events at the ports take far too long to simulate.
  task automatic test_word_wrap();
    logic [31:0] low;
    logic [31:0] high;
    for (int kind = 0; kind < 3; kind++) begin
      bit high_queue = kind == 1;
      int q = high_queue ? PresetHigh : PresetLow;
      logic [11:0] low_addr = counter_addr(q, 8 * kind);
      logic [11:0] high_addr = counter_addr(q, 8 * kind + 4);
      logic [StatWidth-1:0] want;

      // One event a step across the wrap
      preset_counter(high_queue, kind, 40'h00_FFFF_FFFD);
      for (int step = 0; step < 5; step++) begin
        want = model_count(kind, q);
        read_reg(low_addr, low);
        read_reg(high_addr, high);
        check(low == want[31:0] && high == 32'(want[39:32]), $sformatf(
              "counter %0d of queue %0d at %0h reads LO 0x%08h and HI 0x%08h",
              kind,
              q,
              want,
              low,
              high
              ));
        present(event_of(kind, q));
        @(negedge clk);
        present(no_events());
      end

      // The event in the setup cycle of the LO read is in it and in the HI bits
      preset_counter(high_queue, kind, 40'h00_FFFF_FFFF);
      present(event_of(kind, q));
      fork
        read_reg(low_addr, low);
        begin
          @(negedge clk);
          present(no_events());
        end
      join
      read_reg(high_addr, high);
      check(low == 32'h0 && high == 32'h1, $sformatf(
            "counter %0d of queue %0d wrapped in the setup cycle reads LO 0x%08h and HI 0x%08h",
            kind,
            q,
            low,
            high
            ));

      // Events that cross the wrap between the two reads stay out of the HI word
      preset_counter(high_queue, kind, 40'h00_FFFF_FFFE);
      read_reg(low_addr, low);
      repeat (3) begin
        present(event_of(kind, q));
        @(negedge clk);
      end
      present(no_events());
      read_reg(high_addr, high);
      check(low == 32'hFFFF_FFFE && high == 32'h0, $sformatf(
            "counter %0d of queue %0d read across the wrap gives LO 0x%08h and HI 0x%08h",
            kind,
            q,
            low,
            high
            ));
      want = model_count(kind, q);
      read_reg(low_addr, low);
      read_reg(high_addr, high);
      check(
          want == 40'h01_0000_0001 && low == 32'h1 && high == 32'h1, $sformatf(
          "counter %0d of queue %0d past the wrap reads LO 0x%08h and HI 0x%08h", kind, q, low, high
          ));
    end
    expect_counters("after the word wrap");
  endtask

  // Cycles from the setup of a write to the cycle whose edge stores it, seen
  // on the shadow output
  task automatic measure_write_offset(output int offset);
    logic [31:0] rdata;
    bit err;
    int setup = cycle;
    bit done = 1'b0;
    count_t target = count_t'(model[class_addr(0, 'h04)] ^ 32'h1);
    offset = -1;
    fork
      begin
        apb(1'b1, class_addr(0, 'h04), 32'(target), 4'hF, rdata, err);
        check(!err, "reserve write ended with PSLVERR");
        done = 1'b1;
      end
      while (!done) begin
        @(negedge clk);
        if (offset < 0 && cfg.shadow_pool[0].reserve == target) offset = cycle - 1 - setup;
      end
    join
    model[class_addr(0, 'h04)] = 32'(target);
    check(offset >= 0, "write never reached the shadow output");
    write_reg(class_addr(0, 'h04), class_reset(0, 'h04));
  endtask

  // W1C of one bit with its error event in exactly one cycle of the access
  bit irq_fell;

  task automatic clear_with_event(int bit_index, events_t e, int offset, int write_at);
    logic [31:0] rdata;
    bit err;
    int setup = cycle;
    bit done = 1'b0;
    irq_fell = 1'b0;
    fork
      begin
        apb(1'b1, ErrorAddr, 32'h1 << bit_index, 4'hF, rdata, err);
        check(!err, "ERROR clear ended with PSLVERR");
        done = 1'b1;
      end
      while (!done) begin
        if (cycle - setup == offset) present(e);
        else present(no_events());
        @(negedge clk);
        if (!irq) irq_fell = 1'b1;
      end
    join
    present(no_events());
    repeat (2) begin
      @(negedge clk);
      if (!irq) irq_fell = 1'b1;
    end
    if (offset < write_at) error_model[bit_index] = 1'b0;
  endtask

  // Sticky bits, W1C and the interrupt
  task automatic test_error_irq();
    events_t e;
    write_reg(ErrorAddr, 32'h7);
    error_model = '0;
    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      write_reg(IrqEnableAddr, 32'h1 << bit_index);
      check(!irq, "IRQ high with no error");

      // Raise the bit
      e = no_events();
      if (bit_index == ErrorLosslessDrop) e.lossless_drop = 1'b1;
      if (bit_index == ErrorLengthError) begin
        e.len_drop = 1'b1;
        e.len_drop_queue = 0;
      end
      if (bit_index == ErrorCommitRefused) begin
        write_reg(class_addr(0, 'h04), NumCells);
        commit();
        write_reg(class_addr(0, 'h04), class_reset(0, 'h04));
      end else begin
        present(e);
        @(negedge clk);
        present(no_events());
      end
      @(negedge clk);
      @(negedge clk);
      check(irq, $sformatf("IRQ low with error bit %0d enabled", bit_index));
      expect_reg(ErrorAddr, 32'(error_model), "error raised");

      // Other enables leave IRQ low
      write_reg(IrqEnableAddr, ~(32'h1 << bit_index));
      @(negedge clk);
      check(!irq, $sformatf("IRQ high with error bit %0d masked", bit_index));
      write_reg(IrqEnableAddr, 32'h1 << bit_index);
      @(negedge clk);
      check(irq, $sformatf("IRQ low after enable of bit %0d", bit_index));

      // A clear with no byte lane or of another bit leaves it
      write_reg(ErrorAddr, 32'h7, 4'b0);
      write_reg(ErrorAddr, ~(32'h1 << bit_index));
      error_model &= 3'(1 << bit_index);
      expect_reg(ErrorAddr, 32'(error_model), "clear of the other bits");
      check(irq, "IRQ dropped by a clear of other bits");

      // A new error during the clear wins. We find the write cycle from the
      // shadow output, then put one event just before it and one in it.
      if (bit_index != ErrorCommitRefused) begin
        int write_at;
        measure_write_offset(write_at);
        clear_with_event(bit_index, e, write_at - 1, write_at);
        check(error_model[bit_index] == 1'b0, "model kept an error raised before its clear");
        expect_reg(ErrorAddr, 32'(error_model), "error raised before its clear");
        present(e);
        @(negedge clk);
        present(no_events());
        clear_with_event(bit_index, e, write_at, write_at);
        check(error_model[bit_index], "model lost an error raised with its clear");
        check(!irq_fell, $sformatf("IRQ fell at a clear of bit %0d that met a new error", bit_index
              ));
        expect_reg(ErrorAddr, 32'(error_model), "new error in the clear cycle");
      end

      // Clear
      write_reg(ErrorAddr, 32'h1 << bit_index);
      error_model[bit_index] = 1'b0;
      expect_reg(ErrorAddr, 32'(error_model), "cleared");
      @(negedge clk);
      check(!irq, $sformatf("IRQ high after clear of bit %0d", bit_index));
    end
    write_reg(IrqEnableAddr, 32'h0);
    expect_counters("after error events");
  endtask

  // High-water marks and the pause view
  task automatic drive_occupancy(int total, int per_class[NumClasses]);
    cls.total = count_t'(total);
    if (total > total_mark_model) total_mark_model = total;
    for (int k = 0; k < NumClasses; k++) begin
      cls.occupancy[k] = count_t'(per_class[k]);
      if (per_class[k] > class_mark_model[k]) class_mark_model[k] = per_class[k];
    end
    @(negedge clk);
  endtask

  task automatic expect_marks(string what);
    expect_reg(TotalOccupancyAddr, 32'(cls.total) | (32'(total_mark_model) << 16), what);
    for (int k = 0; k < NumClasses; k++) begin
      expect_reg(class_addr(k, 'h1C), 32'(cls.occupancy[k]) | (32'(class_mark_model[k]) << 16),
                 what);
    end
  endtask

  task automatic test_marks();
    int per_class[NumClasses];
    for (int n = 0; n < 20; n++) begin
      int total = 0;
      for (int k = 0; k < NumClasses; k++) begin
        per_class[k] = $urandom_range(NumCells / NumClasses);
        total += per_class[k];
      end
      drive_occupancy(total, per_class);
      expect_marks($sformatf("marks, step %0d", n));
      if (n % 5 == 4) begin
        write_reg(HwmClearAddr, 32'h1);
        total_mark_model = int'(cls.total);
        for (int k = 0; k < NumClasses; k++) class_mark_model[k] = int'(cls.occupancy[k]);
        expect_marks("after HWM_CLEAR");
      end
    end
    // Reads while the occupancy rises every cycle never see a mark below the
    // live value or outside the marks of the setup and completion cycles
    for (int n = 0; n < 100; n++) begin
      logic [31:0] rdata;
      int mark_seen[int];
      bit done = 1'b0;
      cls.total = '0;
      write_reg(HwmClearAddr, 32'h1);
      total_mark_model = 0;
      fork
        begin
          read_reg(TotalOccupancyAddr, rdata);
          done = 1'b1;
        end
        while (!done) begin
          cls.total = cls.total + count_t'($urandom_range(2, 1));
          if (int'(cls.total) > total_mark_model) total_mark_model = int'(cls.total);
          mark_seen[cycle] = total_mark_model;
          @(negedge clk);
        end
      join
      check(rdata[27:16] >= rdata[11:0], $sformatf(
            "mark 0x%03h below the live value 0x%03h", rdata[27:16], rdata[11:0]));
      check(
          int'(rdata[27:16]) >= mark_seen[last_setup_cycle]
            && int'(rdata[27:16]) <= mark_seen[last_done_cycle],
          $sformatf(
          "mark %0d outside %0d to %0d",
          rdata[27:16],
          mark_seen[last_setup_cycle],
          mark_seen[last_done_cycle]
          ));
    end

    // A write of zero or without lane 0 restarts nothing
    for (int k = 0; k < NumClasses; k++) per_class[k] = 0;
    drive_occupancy(0, per_class);
    write_reg(HwmClearAddr, 32'h0);
    write_reg(HwmClearAddr, 32'h1, 4'b1110);
    expect_marks("HWM_CLEAR without a one in bit 0");
    write_reg(HwmClearAddr, 32'h1);
    total_mark_model = 0;
    for (int k = 0; k < NumClasses; k++) class_mark_model[k] = 0;
    expect_marks("HWM_CLEAR at zero");

    for (int n = 0; n < 10; n++) begin
      logic [PauseWidth-1:0] used = PauseWidth'((1 << NumClasses) - 1);
      pause_tx = PauseWidth'($urandom);
      pause_rx = PauseWidth'($urandom);
      @(negedge clk);
      expect_reg(PauseAddr, {16'b0, pause_rx & used, pause_tx & used}, "PAUSE");
    end
    pause_tx = '0;
    pause_rx = '0;
  endtask

  // Accesses without idle cycles between them
  task automatic test_back_to_back();
    logic [31:0] rdata;
    bit err;
    for (int n = 0; n < 50; n++) begin
      int k = $urandom_range(NumClasses - 1);
      logic [31:0] value = $urandom;
      int setup;
      write_reg(class_addr(k, 'h18), value);
      setup = last_done_cycle;
      read_reg(class_addr(k, 'h18), rdata);
      check(last_setup_cycle == setup + 1, "host left a gap");
      check(rdata == model[class_addr(k, 'h18)], "read right after a write");
      apb(1'b1, 12'h0FC, value, 4'hF, rdata, err);
      check(err, "unmapped write between accesses");
      read_reg(class_addr(k, 'h18), rdata);
      check(rdata == model[class_addr(k, 'h18)], "read right after an error");
    end
    for (int k = 0; k < NumClasses; k++) write_reg(class_addr(k, 'h18), class_reset(k, 'h18));
  endtask

  initial begin
    cfg.ing_refused = 1'b0;
    cfg.ing_applied = 1'b0;
    cfg.egr_apply = 1'b0;
    cls.total = '0;
    for (int k = 0; k < NumClasses; k++) cls.occupancy[k] = '0;
    build_map();
    reset_models();
    test_first_access();
    test_reset_values();
    test_header();
    test_read_write();
    test_errors();
    test_commit();
    test_counters();
    test_word_wrap();
    test_error_irq();
    test_marks();
    test_back_to_back();
    test_reset_values_after_reset();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // A second reset returns every field
  task automatic test_reset_values_after_reset();
    reset_dut(3);
    rst_n = 1'b1;
    @(negedge clk);
    cls.total = '0;
    for (int k = 0; k < NumClasses; k++) cls.occupancy[k] = '0;
    test_reset_values();
    expect_counters("after reset");
  endtask

endmodule
