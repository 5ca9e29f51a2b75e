// Ingress pool settings in use, taken from the shadow when admission applies them
module utm_ghost_config
  import utm_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
           utm_cfg_if       cfg,
    output class_pool_cfg_t pool [NumClasses]
);

  // In reset we load the reset values rather than the shadow, because the
  // shadow is cleared by the same edge and a reset of one edge would leave
  // its old values here
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NumClasses; k++) begin
        pool[k] <= reset_pool(k);
      end
    end else if (cfg.ing_pending && cfg.ing_applied) begin
      pool <= cfg.shadow_pool;
    end
  end

endmodule
