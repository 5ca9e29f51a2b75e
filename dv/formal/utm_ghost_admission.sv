// Ghost of the pending arrival and the pushout run it may start
module utm_ghost_admission
  import utm_pkg::*;
  import utm_ghost_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
           utm_adm_if       adm,
           utm_po_if        po,
           utm_unlink_if    unlink,
           utm_class_if     cls,
    input  class_pool_cfg_t pool        [NumClasses],
    output logic            pending,
    output logic            run_active,
    output class_t          run_class,
    output logic            run_now,
    output logic            started,
    output logic            evicted,
    output pool_t           margin_best,
    output logic            pushout_mode
);

  class_t arrival_class;
  pkt_cells_t arrival_cells;
  class_t run_class_now;

  logic accept;
  class_t accept_class;
  pool_t free_space;
  pool_t margin_accept;
  pool_t margin_pending;
  pool_t margin_seen;

  assign accept = adm.req_valid && adm.req_ready;
  assign accept_class = cls.queue_class[adm.req_queue];

  // Margin F + E(c) - s under this cycle's counters, best seen since the request
  assign free_space = shared_free(pool, cls.occupancy);
  assign margin_accept = free_space + evictable_space(
      pool, cls.occupancy, cls.in_flight, accept_class
  ) - shared_need(
      pool, cls.occupancy, accept_class, adm.req_cells
  );
  assign margin_pending = free_space + evictable_space(
      pool, cls.occupancy, cls.in_flight, arrival_class
  ) - shared_need(
      pool, cls.occupancy, arrival_class, arrival_cells
  );
  assign margin_best = (margin_seen > margin_pending) ? margin_seen : margin_pending;
  assign pushout_mode = pool[arrival_class].pushout && !pool[arrival_class].lossless;

  // Arrival from request to answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending       <= 1'b0;
      arrival_class <= '0;
      arrival_cells <= '0;
      started       <= 1'b0;
      evicted       <= 1'b0;
      margin_seen   <= '0;
    end else begin
      if (accept) begin
        pending       <= 1'b1;
        arrival_class <= accept_class;
        arrival_cells <= adm.req_cells;
        started       <= 1'b0;
        evicted       <= 1'b0;
        margin_seen   <= margin_accept;
      end else begin
        if (adm.resp_valid) begin
          pending <= 1'b0;
        end
        margin_seen <= margin_best;
      end
      if (pending && po.start) begin
        started <= 1'b1;
      end
      if (pending && unlink.done && unlink.accepted) begin
        evicted <= 1'b1;
      end
    end
  end

  // A run may name its first victim in the cycle it starts, or in the decision
  // cycle before it, where pushout offers the unlink before the decision is known
  assign run_now = run_active || po.start || (pending && po.decide);
  assign run_class_now = run_active ? run_class : arrival_class;

  // Pushout run from start to done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_active <= 1'b0;
      run_class  <= '0;
    end else if (po.start) begin
      run_active <= 1'b1;
      run_class  <= arrival_class;
    end else if (po.done) begin
      run_active <= 1'b0;
    end
  end

endmodule
