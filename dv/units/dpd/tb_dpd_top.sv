// Testbench wrapper of mtp_dpd with the configuration and LUT write fields as plain ports
module tb_dpd_top
  import mtp_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic [15:0] in_i,
    input  logic [15:0] in_q,
    input  logic        in_marker,
    input  logic        cfg_bypass,
    input  logic        cfg_lut_bank,
    input  logic [ 7:0] cfg_branch_en,
    input  logic [ 7:0] cfg_cross_d,
    input  logic [ 7:0] cfg_cross_e,
    output logic [15:0] out0_i,
    output logic [15:0] out0_q,
    output logic [15:0] out1_i,
    output logic [15:0] out1_q,
    output logic        out_marker,
    input  logic        lut_wr_valid,
    output logic        lut_wr_ready,
    input  logic [ 1:0] lut_wr_chain,
    input  logic        lut_wr_bank,
    input  logic [ 2:0] lut_wr_branch,
    input  logic [ 5:0] lut_wr_entry,
    input  logic [15:0] lut_wr_i,
    input  logic [15:0] lut_wr_q,
    output logic        hb_sat_event,
    output logic [ 1:0] dpd_sat_event
);

  mtp_tx_sample_t composite;
  mtp_chain_cfg_t chain_cfg;
  mtp_tx_pair_t pair;
  mtp_lut_wr_t lut_wr;

  // Fields other than dpd are all ones, which the unit must ignore, and the chain is not wide
  always_comb begin
    chain_cfg = '1;
    chain_cfg.wide = 1'b0;
    chain_cfg.dpd.bypass = cfg_bypass;
    chain_cfg.dpd.lut_bank = cfg_lut_bank;
    chain_cfg.dpd.branch_en = cfg_branch_en;
    chain_cfg.dpd.cross_d = cfg_cross_d;
    chain_cfg.dpd.cross_e = cfg_cross_e;
  end

  assign composite.marker = in_marker;
  assign composite.s.i = in_i;
  assign composite.s.q = in_q;

  assign lut_wr.chain = lut_wr_chain;
  assign lut_wr.bank = lut_wr_bank;
  assign lut_wr.branch = lut_wr_branch;
  assign lut_wr.entry = lut_wr_entry;
  assign lut_wr.gain.i = lut_wr_i;
  assign lut_wr.gain.q = lut_wr_q;

  mtp_dpd u_dpd (
      .clk          (clk),
      .rst_n        (rst_n),
      .out_of_reset (rst_n),
      .composite    (composite),
      .chain_cfg    (chain_cfg),
      .pair         (pair),
      .ref_pair     (),
      .lut_wr_valid (lut_wr_valid),
      .lut_wr_ready (lut_wr_ready),
      .lut_wr       (lut_wr),
      .hb_sat_event (hb_sat_event),
      .dpd_sat_event(dpd_sat_event)
  );

  assign out0_i = pair.p.s0.i;
  assign out0_q = pair.p.s0.q;
  assign out1_i = pair.p.s1.i;
  assign out1_q = pair.p.s1.q;
  assign out_marker = pair.marker;

endmodule
