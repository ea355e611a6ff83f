// Cover points of the carrier layouts and bandwidth classes
module mtp_duc_cover
  import mtp_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           strobe,
    input mtp_chain_cfg_t chain_cfg
);

  logic [CarriersPerChain-1:0] active;
  logic [3:0] class_active;

  assign active[0] = chain_cfg.enable && chain_cfg.carrier[0].enable;
  assign active[1] = chain_cfg.enable && chain_cfg.carrier[1].enable;

  always_comb begin
    class_active = '0;
    for (int c = 0; c < CarriersPerChain; c++) begin
      if (active[c]) class_active[chain_cfg.carrier[c].bw_class] = 1'b1;
    end
  end

  c_duc_one_carrier :
  cover property (@(posedge clk) disable iff (!rst_n) strobe && ^active);

  c_duc_two_carriers :
  cover property (@(posedge clk) disable iff (!rst_n) strobe && &active);

  c_duc_class_0 :
  cover property (@(posedge clk) disable iff (!rst_n) strobe && class_active[0]);

  c_duc_class_1 :
  cover property (@(posedge clk) disable iff (!rst_n) strobe && class_active[1]);

  c_duc_class_2 :
  cover property (@(posedge clk) disable iff (!rst_n) strobe && class_active[2]);

  c_duc_class_3 :
  cover property (@(posedge clk) disable iff (!rst_n) strobe && class_active[3]);

endmodule

bind mtp_duc mtp_duc_cover u_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .strobe   (strobe),
    .chain_cfg(chain_cfg)
);
