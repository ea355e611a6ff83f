// Testbench wrapper of two whole CFRs linked as the lead and partner of a wide pair
module tb_cfr_pair_top
  import mtp_pkg::*;
  import mtp_cfr_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  mtp_tx_sample_t                 din0,
    input  mtp_tx_sample_t                 din1,
    input  mtp_chain_cfg_t                 chain_cfg,
    output mtp_tx_sample_t                 dout0,
    output mtp_tx_sample_t                 dout1,
    output logic           [CfrStages-1:0] miss0_event,
    output logic           [CfrStages-1:0] miss1_event,
    output logic                           clip0_event,
    output logic                           clip1_event,
    output logic                           clip0_wide,
    output logic                           clip1_wide,
    input  logic                           pulse_wr_valid,
    input  logic                           pulse_wr_half,
    output logic                           pulse_wr_ready,
    input  mtp_pulse_wr_t                  pulse_wr
);

  mtp_cfr_link_t link [2];
  logic          ready[2];

  mtp_cfr #(
      .Partner(1'b0)
  ) u_lead (
      .clk           (clk),
      .rst_n         (rst_n),
      .din           (din0),
      .chain_cfg     (chain_cfg),
      .dout          (dout0),
      .miss_event    (miss0_event),
      .clip_event    (clip0_event),
      .clip_wide     (clip0_wide),
      .pulse_wr_valid(pulse_wr_valid && !pulse_wr_half),
      .pulse_wr_ready(ready[0]),
      .pulse_wr      (pulse_wr),
      .link_out      (link[0]),
      .link_in       (link[1])
  );

  mtp_cfr #(
      .Partner(1'b1)
  ) u_partner (
      .clk           (clk),
      .rst_n         (rst_n),
      .din           (din1),
      .chain_cfg     (chain_cfg),
      .dout          (dout1),
      .miss_event    (miss1_event),
      .clip_event    (clip1_event),
      .clip_wide     (clip1_wide),
      .pulse_wr_valid(pulse_wr_valid && pulse_wr_half),
      .pulse_wr_ready(ready[1]),
      .pulse_wr      (pulse_wr),
      .link_out      (link[1]),
      .link_in       (link[0])
  );

  assign pulse_wr_ready = pulse_wr_half ? ready[1] : ready[0];

endmodule
