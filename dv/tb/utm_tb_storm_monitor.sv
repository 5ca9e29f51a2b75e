// Refused pops, and pops and evictions that request one queue in the same
// cycle, seen at the queue manager for the cover points. A request that met
// the other one and is refused lost that packet to it.
module utm_tb_storm_monitor
  import utm_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
          utm_pop_if    pop,
          utm_unlink_if unlink
);

  bit pop_met[$];
  bit unlink_met[$];
  bit pop_meeting;
  bit unlink_meeting;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      pop_met.delete();
      unlink_met.delete();
      pop_meeting = 0;
      unlink_meeting = 0;
    end else begin
      if (pop.valid && unlink.valid && pop.queue == unlink.queue) begin
        pop_meeting = 1;
        unlink_meeting = 1;
        utm_tb_pkg::queue_meets++;
      end

      // Outcomes come in the order the requests were taken
      if (pop.done && pop_met.size() > 0) begin
        automatic bit met = pop_met.pop_front();
        if (!pop.accepted) begin
          utm_tb_pkg::refused_pops++;
          if (met) utm_tb_pkg::pop_eviction_meets++;
        end
      end
      if (unlink.done && unlink_met.size() > 0) begin
        automatic bit met = unlink_met.pop_front();
        if (!unlink.accepted && met) utm_tb_pkg::pop_eviction_meets++;
      end
      if (pop.valid && pop.ready) begin
        pop_met.push_back(pop_meeting);
        pop_meeting = 0;
      end
      if (unlink.valid && unlink.ready) begin
        unlink_met.push_back(unlink_meeting);
        unlink_meeting = 0;
      end
    end
  end

endmodule

bind utm_top utm_tb_storm_monitor u_storm_monitor (
    .clk   (clk),
    .rst_n (rst_n),
    .pop   (pop),
    .unlink(unlink)
);
