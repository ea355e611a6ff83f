// Testbench wrapper of the two predistorters of a pair, linked and fed as the top feeds them
module tb_dpd_pair_top
  import mtp_pkg::*;
  import mtp_dpd_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic [15:0] in0_i,
    input  logic [15:0] in0_q,
    input  logic [15:0] in1_i,
    input  logic [15:0] in1_q,
    input  logic        in_marker,
    input  logic        cfg_wide,
    input  logic        cfg_bypass,
    input  logic        cfg_lut_bank,
    input  logic [ 7:0] cfg_branch_en,
    input  logic [ 7:0] cfg_cross_d,
    input  logic [ 7:0] cfg_cross_e,
    output logic [15:0] lead0_i,
    output logic [15:0] lead0_q,
    output logic [15:0] lead1_i,
    output logic [15:0] lead1_q,
    output logic [15:0] partner0_i,
    output logic [15:0] partner0_q,
    output logic [15:0] partner1_i,
    output logic [15:0] partner1_q,
    output logic        lead_marker,
    output logic        partner_marker,
    output logic [63:0] lead_ref,
    output logic [63:0] partner_ref,
    output logic        lead_ref_marker,
    output logic        partner_ref_marker,
    input  logic        lut_wr_valid,
    output logic        lut_wr_ready,
    output logic        lead_ready,
    output logic        partner_ready,
    input  logic [ 1:0] lut_wr_chain,
    input  logic        lut_wr_bank,
    input  logic [ 2:0] lut_wr_branch,
    input  logic [ 5:0] lut_wr_entry,
    input  logic [15:0] lut_wr_i,
    input  logic [15:0] lut_wr_q,
    output logic        lead_hb_sat,
    output logic        partner_hb_sat,
    output logic [ 1:0] lead_dpd_sat,
    output logic [ 1:0] partner_dpd_sat
);

  mtp_chain_cfg_t chain_cfg;
  mtp_tx_sample_t lead_composite;
  mtp_tx_sample_t partner_composite;
  mtp_tx_pair_t lead_pair;
  mtp_tx_pair_t partner_pair;
  mtp_tx_pair_t lead_ref_pair;
  mtp_tx_pair_t partner_ref_pair;
  mtp_lut_wr_t lut_wr;
  mtp_dpd_link_t lead_link;
  mtp_dpd_link_t partner_link;

  // Both halves see the same slice, and fields other than dpd and wide are all ones
  always_comb begin
    chain_cfg = '1;
    chain_cfg.wide = cfg_wide;
    chain_cfg.dpd.bypass = cfg_bypass;
    chain_cfg.dpd.lut_bank = cfg_lut_bank;
    chain_cfg.dpd.branch_en = cfg_branch_en;
    chain_cfg.dpd.cross_d = cfg_cross_d;
    chain_cfg.dpd.cross_e = cfg_cross_e;
  end

  assign lead_composite.marker = in_marker;
  assign lead_composite.s.i = in0_i;
  assign lead_composite.s.q = in0_q;
  assign partner_composite.marker = in_marker;
  assign partner_composite.s.i = in1_i;
  assign partner_composite.s.q = in1_q;

  assign lut_wr.chain = lut_wr_chain;
  assign lut_wr.bank = lut_wr_bank;
  assign lut_wr.branch = lut_wr_branch;
  assign lut_wr.entry = lut_wr_entry;
  assign lut_wr.gain.i = lut_wr_i;
  assign lut_wr.gain.q = lut_wr_q;

  // A wide chain's write goes to both halves, each taking it only while the other is ready
  logic to_lead;
  logic to_partner;
  logic lead_valid;
  logic partner_valid;

  assign to_lead = cfg_wide || !lut_wr_chain[0];
  assign to_partner = cfg_wide || lut_wr_chain[0];
  assign lead_valid = lut_wr_valid && to_lead && (!to_partner || partner_ready);
  assign partner_valid = lut_wr_valid && to_partner && (!to_lead || lead_ready);
  assign lut_wr_ready = (!to_lead || lead_ready) && (!to_partner || partner_ready);

  mtp_dpd #(
      .Partner(1'b0)
  ) u_lead (
      .clk          (clk),
      .rst_n        (rst_n),
      .out_of_reset (rst_n),
      .composite    (lead_composite),
      .chain_cfg    (chain_cfg),
      .pair         (lead_pair),
      .ref_pair     (lead_ref_pair),
      .lut_wr_valid (lead_valid),
      .lut_wr_ready (lead_ready),
      .lut_wr       (lut_wr),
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
      .out_of_reset (rst_n),
      .composite    (partner_composite),
      .chain_cfg    (chain_cfg),
      .pair         (partner_pair),
      .ref_pair     (partner_ref_pair),
      .lut_wr_valid (partner_valid),
      .lut_wr_ready (partner_ready),
      .lut_wr       (lut_wr),
      .link_out     (partner_link),
      .link_in      (lead_link),
      .hb_sat_event (partner_hb_sat),
      .dpd_sat_event(partner_dpd_sat)
  );

  assign lead0_i = lead_pair.p.s0.i;
  assign lead0_q = lead_pair.p.s0.q;
  assign lead1_i = lead_pair.p.s1.i;
  assign lead1_q = lead_pair.p.s1.q;
  assign partner0_i = partner_pair.p.s0.i;
  assign partner0_q = partner_pair.p.s0.q;
  assign partner1_i = partner_pair.p.s1.i;
  assign partner1_q = partner_pair.p.s1.q;
  assign lead_marker = lead_pair.marker;
  assign partner_marker = partner_pair.marker;
  assign lead_ref = lead_ref_pair.p;
  assign partner_ref = partner_ref_pair.p;
  assign lead_ref_marker = lead_ref_pair.marker;
  assign partner_ref_marker = partner_ref_pair.marker;

endmodule
