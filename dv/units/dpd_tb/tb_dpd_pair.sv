// The two predistorters of a wide pair, linked and fed as the top feeds them
module tb_dpd_pair
  import mtp_pkg::*;
  import mtp_dpd_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 out_of_reset,
    input  mtp_tx_sample_t       lead_composite,
    input  mtp_tx_sample_t       partner_composite,
    input  mtp_chain_cfg_t       chain_cfg,
    input  logic                 lut_wr_valid,
    output logic                 lut_wr_ready,
    input  mtp_lut_wr_t          lut_wr,
    input  logic                 lut_bank_own,
    input  logic                 lut_bank_sel,
    output mtp_tx_pair_t         lead_pair,
    output mtp_tx_pair_t         partner_pair,
    output mtp_tx_pair_t         lead_ref,
    output mtp_tx_pair_t         partner_ref,
    output logic                 lead_ready,
    output logic                 partner_ready,
    output logic                 lead_hb_sat,
    output logic                 partner_hb_sat,
    output logic           [1:0] lead_dpd_sat,
    output logic           [1:0] partner_dpd_sat
);

  mtp_dpd_link_t lead_link;
  mtp_dpd_link_t partner_link;

  // Every write reaches both halves, and each takes it only while the other is ready
  logic lead_valid;
  logic partner_valid;

  assign lead_valid = lut_wr_valid && partner_ready;
  assign partner_valid = lut_wr_valid && lead_ready;
  assign lut_wr_ready = lead_ready && partner_ready;

  mtp_dpd #(
      .Partner(1'b0)
  ) u_lead (
      .clk          (clk),
      .rst_n        (rst_n),
      .out_of_reset (out_of_reset),
      .composite    (lead_composite),
      .chain_cfg    (chain_cfg),
      .pair         (lead_pair),
      .ref_pair     (lead_ref),
      .lut_wr_valid (lead_valid),
      .lut_wr_ready (lead_ready),
      .lut_wr       (lut_wr),
      .lut_bank_own (lut_bank_own),
      .lut_bank_sel (lut_bank_sel),
      .link_out     (lead_link),
      .link_in      (partner_link),
      .hb_sat_event (lead_hb_sat),
      .dpd_sat_event(lead_dpd_sat)
  );

  mtp_dpd #(
      .Partner(1'b1)
  ) u_partner (
      .clk          (clk),
      .rst_n        (rst_n),
      .out_of_reset (out_of_reset),
      .composite    (partner_composite),
      .chain_cfg    (chain_cfg),
      .pair         (partner_pair),
      .ref_pair     (partner_ref),
      .lut_wr_valid (partner_valid),
      .lut_wr_ready (partner_ready),
      .lut_wr       (lut_wr),
      .lut_bank_own (lut_bank_own),
      .lut_bank_sel (lut_bank_sel),
      .link_out     (partner_link),
      .link_in      (lead_link),
      .hb_sat_event (partner_hb_sat),
      .dpd_sat_event(partner_dpd_sat)
  );

endmodule
