// Ingress pool settings in use, taken from the shadow when admission applies them
module utm_ghost_config
  import utm_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
           utm_cfg_if       cfg,
    output class_pool_cfg_t pool [NumClasses]
);

  always_ff @(posedge clk) begin
    if (!rst_n || (cfg.ing_pending && cfg.ing_applied)) begin
      pool <= cfg.shadow_pool;
    end
  end

endmodule
