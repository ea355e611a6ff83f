// Testbench wrapper: the DUCs of a pair, with the partner fed as the top level feeds it
module tb_duc_pair_top
  import mtp_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        out_of_reset,
    input  logic                                        strobe,
    input  logic                                        marker,
    input  mtp_chain_cfg_t                              lead_cfg,
    input  mtp_chain_cfg_t                              partner_cfg,
    // Carrier ports of both chains
    input  logic           [CarriersPerChain-1:0][31:0] lead_tdata,
    input  logic           [CarriersPerChain-1:0]       lead_tvalid,
    output logic           [CarriersPerChain-1:0]       lead_tready,
    input  logic           [CarriersPerChain-1:0][31:0] partner_tdata,
    input  logic           [CarriersPerChain-1:0]       partner_tvalid,
    output logic           [CarriersPerChain-1:0]       partner_tready,
    // Lanes and events
    output mtp_tx_sample_t                              lead_composite,
    output mtp_tx_sample_t                              partner_composite,
    output logic           [CarriersPerChain-1:0]       lead_underflow,
    output logic           [CarriersPerChain-1:0]       partner_underflow,
    output logic                                        lead_sum_sat,
    output logic                                        partner_sum_sat
);

  logic [CarriersPerChain-1:0][31:0] partner_in_tdata;
  logic [CarriersPerChain-1:0]       partner_in_tvalid;

  // Partner inputs
  assign partner_in_tdata  = partner_cfg.wide ? lead_tdata : partner_tdata;
  assign partner_in_tvalid = partner_cfg.wide ? lead_tvalid : partner_tvalid;

  mtp_duc #(
      .Partner(1'b0)
  ) u_lead (
      .clk            (clk),
      .rst_n          (rst_n),
      .out_of_reset   (out_of_reset),
      .strobe         (strobe),
      .marker         (marker),
      .chain_cfg      (lead_cfg),
      .car_tdata      (lead_tdata),
      .car_tvalid     (lead_tvalid),
      .car_tready     (lead_tready),
      .composite      (lead_composite),
      .underflow_event(lead_underflow),
      .sum_sat_event  (lead_sum_sat)
  );

  mtp_duc #(
      .Partner(1'b1)
  ) u_partner (
      .clk            (clk),
      .rst_n          (rst_n),
      .out_of_reset   (out_of_reset),
      .strobe         (strobe),
      .marker         (marker),
      .chain_cfg      (partner_cfg),
      .car_tdata      (partner_in_tdata),
      .car_tvalid     (partner_in_tvalid),
      .car_tready     (partner_tready),
      .composite      (partner_composite),
      .underflow_event(partner_underflow),
      .sum_sat_event  (partner_sum_sat)
  );

endmodule
