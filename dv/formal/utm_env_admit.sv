// Free stand-in for admission: any answer, any holds, a steady queue-to-class map
module utm_env_admit
  import utm_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         ready,
    input  logic                         answer,
    input  logic                         admit,
    input  logic        [NumClasses-1:0] link_hold,
    input  logic                         slack_active,
    input  class_t                       slack_class,
    input  logic signed [  CountWidth:0] slack_cells,
    input  count_t      [NumClasses-1:0] occupancy,
    input  count_t      [NumClasses-1:0] in_flight,
    input  count_t                       total,
           utm_adm_if                    adm,
           utm_po_if                     po,
           utm_cfg_if                    cfg,
           utm_class_if                  cls,
           utm_stat_if                   stat,
    output logic        [PauseWidth-1:0] pause_tx
);

  class_t [NumQueues-1:0] map;
  logic pending;
  queue_t pending_queue;

  // Free map that holds its value, having no reset
  always_ff @(posedge clk) begin
    map <= map;
  end

  // One request at a time, answered some cycles later
  assign adm.req_ready  = rst_n && !pending && ready;
  assign adm.resp_valid = pending && answer;
  assign adm.resp_admit = admit;
  assign adm.resp_class = map[pending_queue];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (adm.req_valid && adm.req_ready) begin
      pending <= 1'b1;
    end else if (adm.resp_valid) begin
      pending <= 1'b0;
    end
    if (adm.req_valid && adm.req_ready) begin
      pending_queue <= adm.req_queue;
    end
  end

  // Class state
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      cls.queue_class[q] = map[q];
    end
    for (int k = 0; k < NumClasses; k++) begin
      cls.occupancy[k] = occupancy[k];
      cls.in_flight[k] = in_flight[k];
      po.excess[k] = '0;
    end
  end
  assign cls.total = total;
  assign cls.link_hold = link_hold;
  assign cls.slack_active = slack_active;
  assign cls.slack_class = slack_class;
  assign cls.slack_cells = slack_cells;
  assign cls.walk_guard = 1'b0;
  assign cls.walk_queue = '0;

  // No runs, no events
  assign po.victim_classes = '0;
  assign po.decide = 1'b0;
  assign po.start = 1'b0;
  assign po.deficit = '0;
  assign cfg.ing_refused = 1'b0;
  assign cfg.ing_applied = 1'b0;
  assign stat.adm_drop = 1'b0;
  assign stat.adm_drop_queue = '0;
  assign stat.lossless_drop = 1'b0;
  assign stat.mismatch = 1'b0;
  assign pause_tx = '0;

endmodule
