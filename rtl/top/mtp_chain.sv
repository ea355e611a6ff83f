// One transmit chain from the carrier ports to the DAC port
module mtp_chain
  import mtp_pkg::*;
#(
    parameter bit Partner = 1'b0
) (
    input logic clk,

    // Reset leaves of the chain units
    input logic duc_rst_n,
    input logic cfr_rst_n,
    input logic dpd_rst_n,
    input logic out_rst_n,
    input logic duc_out_of_reset,
    input logic dpd_out_of_reset,

    input logic           strobe,
    input logic           marker,
    input mtp_chain_cfg_t chain_cfg,

    input  logic [CarriersPerChain-1:0][31:0] car_tdata,
    input  logic [CarriersPerChain-1:0]       car_tvalid,
    output logic [CarriersPerChain-1:0]       car_tready,

    input  logic          pulse_wr_valid,
    output logic          pulse_wr_ready,
    input  mtp_pulse_wr_t pulse_wr,

    input  logic        lut_wr_valid,
    output logic        lut_wr_ready,
    input  mtp_lut_wr_t lut_wr,
    input  logic        lut_bank_own,
    input  logic        lut_bank_sel,

    output mtp_tx_pair_t ref_pair,

    output logic [63:0] dac_data,
    output logic        dac_valid,

    input  logic             pa_fault,
    input  logic             pa_clear,
    output logic             pa_en,
    output logic [GainW-1:0] pa_ramp,
    output logic [      3:0] pa_status,
    output logic             pa_fault_set,

    // Other half of the pair
    output mtp_cfr_pkg::mtp_cfr_link_t cfr_link_out,
    input  mtp_cfr_pkg::mtp_cfr_link_t cfr_link_in,
    output mtp_dpd_pkg::mtp_dpd_link_t dpd_link_out,
    input  mtp_dpd_pkg::mtp_dpd_link_t dpd_link_in,
    output mtp_out_pkg::mtp_out_link_t out_link_out,
    input  mtp_out_pkg::mtp_out_link_t out_link_in,

    output logic [CarriersPerChain-1:0] underflow_event,
    output logic                        sum_sat_event,
    output logic [       CfrStages-1:0] cfr_miss_event,
    output logic                        clip_event,
    output logic                        clip_wide,
    output logic                        hb_sat_event,
    output logic [                 1:0] dpd_sat_event,
    output logic [                 1:0] out_sat_event
);

  mtp_tx_sample_t composite;
  mtp_tx_sample_t crest_reduced;
  mtp_tx_pair_t   predistorted;

  // Upconversion
  mtp_duc #(
      .Partner(Partner)
  ) u_duc (
      .clk            (clk),
      .rst_n          (duc_rst_n),
      .out_of_reset   (duc_out_of_reset),
      .strobe         (strobe),
      .marker         (marker),
      .chain_cfg      (chain_cfg),
      .car_tdata      (car_tdata),
      .car_tvalid     (car_tvalid),
      .car_tready     (car_tready),
      .composite      (composite),
      .underflow_event(underflow_event),
      .sum_sat_event  (sum_sat_event)
  );

  // Crest reduction
  mtp_cfr #(
      .Partner(Partner)
  ) u_cfr (
      .clk           (clk),
      .rst_n         (cfr_rst_n),
      .din           (composite),
      .pulse_wr_valid(pulse_wr_valid),
      .pulse_wr_ready(pulse_wr_ready),
      .pulse_wr      (pulse_wr),
      .chain_cfg     (chain_cfg),
      .dout          (crest_reduced),
      .miss_event    (cfr_miss_event),
      .clip_event    (clip_event),
      .clip_wide     (clip_wide),
      .link_out      (cfr_link_out),
      .link_in       (cfr_link_in)
  );

  // Interpolation and predistortion
  mtp_dpd #(
      .Partner(Partner)
  ) u_dpd (
      .clk          (clk),
      .rst_n        (dpd_rst_n),
      .out_of_reset (dpd_out_of_reset),
      .composite    (crest_reduced),
      .chain_cfg    (chain_cfg),
      .pair         (predistorted),
      .ref_pair     (ref_pair),
      .lut_wr_valid (lut_wr_valid),
      .lut_wr_ready (lut_wr_ready),
      .lut_wr       (lut_wr),
      .lut_bank_own (lut_bank_own),
      .lut_bank_sel (lut_bank_sel),
      .link_out     (dpd_link_out),
      .link_in      (dpd_link_in),
      .hb_sat_event (hb_sat_event),
      .dpd_sat_event(dpd_sat_event)
  );

  // Output stage
  mtp_out #(
      .Partner(Partner)
  ) u_out (
      .clk          (clk),
      .rst_n        (out_rst_n),
      .din          (predistorted),
      .chain_cfg    (chain_cfg),
      .dac_data     (dac_data),
      .dac_valid    (dac_valid),
      .out_sat_event(out_sat_event),
      .pa_fault     (pa_fault),
      .pa_clear     (pa_clear),
      .pa_en        (pa_en),
      .pa_ramp      (pa_ramp),
      .pa_status    (pa_status),
      .pa_fault_set (pa_fault_set),
      .link_out     (out_link_out),
      .link_in      (out_link_in)
  );

endmodule
