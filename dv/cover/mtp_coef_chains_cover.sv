// Cover points of freeze and unfreeze
module mtp_coef_chains_cover #(
    parameter int unsigned NumChains = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NumChains-1:0] frozen_q,
    input logic [NumChains-1:0] unfreeze
);

  logic [NumChains-1:0] frozen_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_before <= '0;
    end else begin
      frozen_before <= frozen_q;
    end
  end

  c_job_freeze :
  cover property (@(posedge clk) disable iff (!rst_n) (frozen_q & ~frozen_before) != '0);

  c_job_unfreeze :
  cover property (@(posedge clk) disable iff (!rst_n) (unfreeze & frozen_q) != '0);

endmodule

bind mtp_coef_chains mtp_coef_chains_cover #(
    .NumChains(NumChains)
) u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .frozen_q(frozen_q),
    .unfreeze(unfreeze)
);
