// Testbench wrapper: mtp_obs on the real mtp_cap, with flat ports for cocotb
module tb_obs_top
  import mtp_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    // Configuration
    input  logic [        11:0] cfg_settle,
    input  logic [         1:0] cfg_cap_len,
    input  logic [        15:0] cfg_flat_len,
    input  logic [        15:0] cfg_sat_limit,
    input  logic [        15:0] cfg_drop_limit,
    input  logic [        15:0] cfg_ratio_lo,
    input  logic [        15:0] cfg_ratio_hi,
    input  logic [         3:0] cfg_dc_shift,
    input  logic [        12:0] cfg_writer_budget,
    // Streams and command
    input  logic                cap_start,
    input  logic [         1:0] cap_chain,
    input  logic [    4*64-1:0] ref_data,
    input  logic [         3:0] ref_marker,
    input  logic [        55:0] fb_data,
    input  logic                fb_valid,
    output logic [         1:0] obs_sel,
    // Status
    output logic                cap_busy,
    output logic                cap_done,
    output logic                cap_fail,
    output logic                cap_discard,
    output logic [         1:0] cap_slot,
    output logic [        15:0] cap_sat_count,
    output logic [        15:0] cap_drop_count,
    output logic [        47:0] cap_ref_power,
    output logic [        47:0] cap_fb_power,
    output logic                cap_flat,
    // Capture memory side, observed
    output logic                ref_push_valid,
    output logic [CapAddrW-1:0] ref_push_addr,
    output logic [CapWordW-1:0] ref_push_data,
    output logic                fb_push_valid,
    output logic [CapAddrW-1:0] fb_push_addr,
    output logic [CapWordW-1:0] fb_push_data,
    output logic [         2:0] ref_level,
    output logic [         2:0] fb_level,
    output logic                alloc_valid,
    output logic                alloc_ok,
    output logic [         1:0] alloc_slot,
    output logic                cap_end_valid,
    output logic [         1:0] cap_end_slot,
    output logic                cap_end_keep,
    output logic [         1:0] eff_len,
    output logic [         3:0] slot_free,
    // Holder release and the export reader
    input  logic                hold_release_valid,
    input  logic [         1:0] hold_release_slot,
    input  logic                exp_req_valid,
    input  logic [CapAddrW-1:0] exp_req_addr,
    output logic                exp_req_ready,
    output logic                exp_rsp_valid,
    output logic [CapWordW-1:0] exp_rsp_data
);

  mtp_obs_cfg_t obs_cfg;
  mtp_arb_cfg_t arb_cfg;
  mtp_tx_pair_t [MaxChains-1:0] ref_pairs;
  mtp_cap_req_t ref_push;
  mtp_cap_req_t fb_push;
  mtp_cap_req_t exp_req;
  mtp_cap_rsp_t exp_rsp;
  mtp_cap_rsp_t adapt_rsp;
  logic adapt_req_ready;
  logic adapt_rsp_valid;
  logic exp_acquire_ok;

  always_comb begin
    obs_cfg = '0;
    obs_cfg.settle = cfg_settle;
    obs_cfg.cap_len = cfg_cap_len;
    obs_cfg.flat_len = cfg_flat_len;
    obs_cfg.sat_limit = cfg_sat_limit;
    obs_cfg.drop_limit = cfg_drop_limit;
    obs_cfg.ratio_lo = cfg_ratio_lo;
    obs_cfg.ratio_hi = cfg_ratio_hi;
    obs_cfg.dc_shift = cfg_dc_shift;
  end

  // Readers are never blocked, writers get the budget under test
  always_comb begin
    arb_cfg.window = 13'd256;
    for (int r = 0; r < CapRequesters; r++) begin
      arb_cfg.budget[r] = 13'd4096;
      arb_cfg.weight[r] = 4'd1;
    end
    arb_cfg.budget[ReqRef] = cfg_writer_budget;
    arb_cfg.budget[ReqFb]  = cfg_writer_budget;
  end

  always_comb begin
    for (int c = 0; c < MaxChains; c++) begin
      ref_pairs[c].marker = ref_marker[c];
      ref_pairs[c].p = ref_data[c*64+:64];
    end
  end

  assign exp_req = '{write: 1'b0, addr: exp_req_addr, wdata: '0};
  assign exp_rsp_data = exp_rsp.rdata;
  assign ref_push_addr = ref_push.addr;
  assign ref_push_data = ref_push.wdata;
  assign fb_push_addr = fb_push.addr;
  assign fb_push_data = fb_push.wdata;

  mtp_obs #(
      .NumChains(MaxChains)
  ) u_obs (
      .clk           (clk),
      .rst_n         (rst_n),
      .obs_cfg       (obs_cfg),
      .cap_start     (cap_start),
      .cap_chain     (cap_chain),
      .ref_pairs     (ref_pairs),
      .fb_data       (fb_data),
      .fb_valid      (fb_valid),
      .obs_sel       (obs_sel),
      .ref_push_valid(ref_push_valid),
      .ref_push      (ref_push),
      .fb_push_valid (fb_push_valid),
      .fb_push       (fb_push),
      .ref_level     (ref_level),
      .fb_level      (fb_level),
      .alloc_valid   (alloc_valid),
      .alloc_ok      (alloc_ok),
      .alloc_slot    (alloc_slot),
      .cap_end_valid (cap_end_valid),
      .cap_end_slot  (cap_end_slot),
      .cap_end_keep  (cap_end_keep),
      .eff_len       (eff_len),
      .cap_busy      (cap_busy),
      .cap_done      (cap_done),
      .cap_fail      (cap_fail),
      .cap_discard   (cap_discard),
      .cap_slot      (cap_slot),
      .cap_sat_count (cap_sat_count),
      .cap_drop_count(cap_drop_count),
      .cap_ref_power (cap_ref_power),
      .cap_fb_power  (cap_fb_power),
      .cap_flat      (cap_flat)
  );

  mtp_cap u_cap (
      .clk               (clk),
      .rst_n             (rst_n),
      .arb_cfg           (arb_cfg),
      .cap_len           (cfg_cap_len),
      .ref_push_valid    (ref_push_valid),
      .ref_push          (ref_push),
      .fb_push_valid     (fb_push_valid),
      .fb_push           (fb_push),
      .ref_level         (ref_level),
      .fb_level          (fb_level),
      .adapt_req_valid   (1'b0),
      .adapt_req_ready   (adapt_req_ready),
      .adapt_req         ('0),
      .adapt_rsp_valid   (adapt_rsp_valid),
      .adapt_rsp         (adapt_rsp),
      .exp_req_valid     (exp_req_valid),
      .exp_req_ready     (exp_req_ready),
      .exp_req           (exp_req),
      .exp_rsp_valid     (exp_rsp_valid),
      .exp_rsp           (exp_rsp),
      .alloc_valid       (alloc_valid),
      .alloc_ok          (alloc_ok),
      .alloc_slot        (alloc_slot),
      .cap_end_valid     (cap_end_valid),
      .cap_end_slot      (cap_end_slot),
      .cap_end_keep      (cap_end_keep),
      .hold_release_valid(hold_release_valid),
      .hold_release_slot (hold_release_slot),
      .exp_acquire_valid (1'b0),
      .exp_acquire_slot  ('0),
      .exp_acquire_ok    (exp_acquire_ok),
      .exp_release_valid (1'b0),
      .exp_release_slot  ('0),
      .slot_free         (slot_free),
      .eff_len           (eff_len)
  );

endmodule
