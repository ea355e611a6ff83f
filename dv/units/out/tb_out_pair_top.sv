// Unit test wrapper of a lead and a partner output stage, linked as the top level links them
module tb_out_pair_top
  import mtp_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  mtp_tx_pair_t         lead_din,
    input  mtp_tx_pair_t         partner_din,
    input  mtp_chain_cfg_t       lead_cfg,
    input  mtp_chain_cfg_t       partner_cfg,
    input  logic                 lead_pa_fault,
    input  logic                 partner_pa_fault,
    input  logic                 lead_pa_clear,
    input  logic                 partner_pa_clear,
    output logic          [63:0] lead_dac_data,
    output logic          [63:0] partner_dac_data,
    output logic                 lead_dac_valid,
    output logic                 partner_dac_valid,
    output logic          [ 1:0] lead_out_sat_event,
    output logic          [ 1:0] partner_out_sat_event,
    output logic                 lead_pa_en,
    output logic                 partner_pa_en,
    output logic          [15:0] lead_pa_ramp,
    output logic          [15:0] partner_pa_ramp,
    output logic          [ 3:0] lead_pa_status,
    output logic          [ 3:0] partner_pa_status,
    output logic                 lead_pa_fault_set,
    output logic                 partner_pa_fault_set
);

  mtp_out_pkg::mtp_out_link_t to_partner;
  mtp_out_pkg::mtp_out_link_t to_lead;

  mtp_out #(
      .Partner(1'b0)
  ) u_lead (
      .clk          (clk),
      .rst_n        (rst_n),
      .din          (lead_din),
      .chain_cfg    (lead_cfg),
      .dac_data     (lead_dac_data),
      .dac_valid    (lead_dac_valid),
      .out_sat_event(lead_out_sat_event),
      .pa_fault     (lead_pa_fault),
      .pa_clear     (lead_pa_clear),
      .pa_en        (lead_pa_en),
      .pa_ramp      (lead_pa_ramp),
      .pa_status    (lead_pa_status),
      .pa_fault_set (lead_pa_fault_set),
      .link_out     (to_partner),
      .link_in      (to_lead)
  );

  mtp_out #(
      .Partner(1'b1)
  ) u_partner (
      .clk          (clk),
      .rst_n        (rst_n),
      .din          (partner_din),
      .chain_cfg    (partner_cfg),
      .dac_data     (partner_dac_data),
      .dac_valid    (partner_dac_valid),
      .out_sat_event(partner_out_sat_event),
      .pa_fault     (partner_pa_fault),
      .pa_clear     (partner_pa_clear),
      .pa_en        (partner_pa_en),
      .pa_ramp      (partner_pa_ramp),
      .pa_status    (partner_pa_status),
      .pa_fault_set (partner_pa_fault_set),
      .link_out     (to_lead),
      .link_in      (to_partner)
  );

endmodule
