// Metope-DFE top level
//
// Four transmit chains (or one in the reduced build) run on one clock with no
// backpressure. Each chain's two carriers are upconverted, summed, crest-reduced,
// interpolated to two samples per clock, predistorted and driven to the DAC port.
// We capture the reference and feedback of one chain at a time for adaptation
// and export, under the APB4 register file and the AXI4 manager.
module mtp_dfe
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 4
) (
    input logic clk,
    input logic rst_n,

    // Carrier inputs, port index chain * 2 + carrier
    input  logic [NumChains*CarriersPerChain-1:0][31:0] car_tdata,
    input  logic [NumChains*CarriersPerChain-1:0]       car_tvalid,
    output logic [NumChains*CarriersPerChain-1:0]       car_tready,

    // DAC ports
    output logic [NumChains-1:0][63:0] dac_data,
    output logic [NumChains-1:0]       dac_valid,

    // Observation receiver
    input  logic [4*FeedbackW-1:0] fb_data,
    input  logic                   fb_valid,
    output logic [  ChainIdxW-1:0] obs_sel,

    // APB4 subordinate
    input  logic [  ApbAddrW-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [  ApbDataW-1:0] pwdata,
    input  logic [ApbDataW/8-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [  ApbDataW-1:0] prdata,
    output logic                  pslverr,

    // AXI4 manager, write channels
    output logic [  AxiIdW-1:0] m_axi_awid,
    output logic [AxiAddrW-1:0] m_axi_awaddr,
    output logic [ AxiLenW-1:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [  AxiIdW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,

    // AXI4 manager, read channels
    output logic [  AxiIdW-1:0] m_axi_arid,
    output logic [AxiAddrW-1:0] m_axi_araddr,
    output logic [ AxiLenW-1:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [  AxiIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,

    // PA control
    output logic [NumChains-1:0]       pa_en,
    output logic [NumChains-1:0][15:0] pa_ramp,
    input  logic [NumChains-1:0]       pa_fault,

    output logic irq
);

  // Per-chain events
  typedef struct packed {
    logic [CarriersPerChain-1:0] underflow;
    logic                        sum_sat;
    logic [CfrStages-1:0]        cfr_miss;
    logic                        clip;
    logic                        hb_sat;
    logic [1:0]                  dpd_sat;
    logic [1:0]                  out_sat;
  } chain_events_t;

  chain_events_t     [NumChains-1:0]      chain_events;

  // PA protection
  logic              [MaxChains-1:0][3:0] pa_status;
  logic              [MaxChains-1:0]      pa_fault_set;
  logic              [MaxChains-1:0]      pa_clear;

  // Pulse rows toward the chains
  logic              [NumChains-1:0]      pulse_wr_valid;
  logic              [NumChains-1:0]      pulse_wr_ready;
  mtp_pulse_wr_t                          pulse_wr;

  // LUT writes toward the chains, before and after the pairing of wide chains
  logic              [NumChains-1:0]      lut_wr_valid;
  logic              [NumChains-1:0]      lut_wr_ready;
  logic              [NumChains-1:0]      chain_lut_valid;
  logic              [NumChains-1:0]      chain_lut_ready;
  mtp_lut_wr_t                            lut_wr;
  logic              [NumChains-1:0]      import_lut_valid;
  logic              [NumChains-1:0]      import_lut_ready;
  mtp_lut_wr_t                            import_lut;

  // Capture length in force
  logic              [  CapLenW-1:0]      eff_len;

  // Coefficient manager
  logic                                   job_valid;
  logic                                   job_ready;
  mtp_job_t                               job;
  logic                                   job_abort;
  logic                                   job_end_valid;
  logic              [ChainIdxW-1:0]      job_end_chain;
  mtp_job_end_e                           job_end;
  mtp_cause_e                             job_end_cause;
  logic                                   job_busy;
  logic              [ChainIdxW-1:0]      job_chain;
  mtp_job_step_e                          job_step;
  mtp_coef_status_t  [NumChains-1:0]      coef_status;
  logic              [ChainIdxW-1:0]      coef_rd_chain;
  logic                                   coef_rd_set;
  logic              [ CoefIdxW-1:0]      coef_rd_index;
  mtp_cfp_t                               coef_rd_data;
  logic                                   coef_wr_valid;
  logic                                   coef_wr_ready;
  mtp_coef_wr_t                           coef_wr;
  logic                                   manager_lut_valid;
  logic                                   manager_lut_ready;
  mtp_lut_wr_t                            manager_lut;
  logic              [NumChains-1:0]      lut_bank_own;
  logic              [NumChains-1:0]      lut_bank_sel;
  logic              [NumChains-1:0]      chain_bank_own;
  logic              [NumChains-1:0]      chain_bank_sel;
  logic              [NumChains-1:0]      lut_bank_writeback;
  logic              [NumChains-1:0][1:0] lut_write_begin;
  logic              [NumChains-1:0][1:0] lut_write_end;
  logic                                   manager_release_valid;
  logic              [ CapSlotW-1:0]      manager_release_slot;
  logic              [NumChains-1:0]      adapt_enable;
  logic              [NumChains-1:0]      tx_change;
  logic              [NumChains-1:0]      unfreeze;

  // Alignment and engine results
  logic                                   align_result_valid;
  mtp_align_result_t                      align_result;
  logic                                   nmse_done;
  mtp_nmse_result_t                       nmse_result;

  // Reset tree leaves
  localparam int unsigned RstCfg = 0;
  localparam int unsigned RstObs = 1;
  localparam int unsigned RstCap = 2;
  localparam int unsigned RstDma = 3;
  localparam int unsigned RstAlign = 4;
  localparam int unsigned RstAdapt = 5;
  localparam int unsigned RstCoef = 6;
  localparam int unsigned RstTop = 7;
  localparam int unsigned RstUnits = 8;
  localparam int unsigned RstDuc = 0;
  localparam int unsigned RstCfr = 1;
  localparam int unsigned RstDpd = 2;
  localparam int unsigned RstOut = 3;
  localparam int unsigned RstDucPort = 4;
  localparam int unsigned RstDpdPort = 5;
  localparam int unsigned RstChainLeaves = 6;

  logic                                     rst_sync_n;
  logic [ RstUnits-1:0]                     unit_rst_n;
  logic [NumChains-1:0][RstChainLeaves-1:0] chain_rst_n;
  logic                                     top_rst_n;

  mtp_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  mtp_rst_tree #(
      .Units      (RstUnits),
      .Chains     (NumChains),
      .ChainLeaves(RstChainLeaves)
  ) u_rst_tree (
      .clk        (clk),
      .rst_n      (rst_n),
      .release_n  (rst_sync_n),
      .unit_rst_n (unit_rst_n),
      .chain_rst_n(chain_rst_n)
  );

  assign top_rst_n = unit_rst_n[RstTop];

  // Register file and commit
  mtp_cfg_t                        cfg;
  logic                            strobe;
  logic                            marker;
  mtp_event_t                      events;
  mtp_cmd_t                        cmd;
  mtp_cmd_status_t                 cmd_status;
  mtp_bank_use_t                   bank_use;
  logic            [NumChains-1:0] coef_clear;

  mtp_cfg #(
      .NumChains(NumChains)
  ) u_cfg (
      .clk               (clk),
      .rst_n             (unit_rst_n[RstCfg]),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .pready            (pready),
      .prdata            (prdata),
      .pslverr           (pslverr),
      .cfg               (cfg),
      .strobe            (strobe),
      .marker            (marker),
      .events            (events),
      .cmd               (cmd),
      .cmd_status        (cmd_status),
      .bank_use          (bank_use),
      .pa_status         (pa_status),
      .pa_fault_set      (pa_fault_set),
      .pa_clear          (pa_clear),
      .irq               (irq),
      .eff_len           (eff_len),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job               (job),
      .job_abort         (job_abort),
      .job_end_valid     (job_end_valid),
      .job_end_chain     (job_end_chain),
      .job_end           (job_end),
      .job_busy          (job_busy),
      .job_chain         (job_chain),
      .job_step          (job_step),
      .coef_status       (coef_status),
      .coef_rd_chain     (coef_rd_chain),
      .coef_rd_set       (coef_rd_set),
      .coef_rd_index     (coef_rd_index),
      .coef_rd_data      (coef_rd_data),
      .align_result_valid(align_result_valid),
      .align_result      (align_result),
      .nmse_done         (nmse_done),
      .nmse_result       (nmse_result),
      .adapt_enable      (adapt_enable),
      .tx_change         (tx_change),
      .unfreeze          (unfreeze),
      .lut_bank_own      (lut_bank_own),
      .lut_bank_sel      (lut_bank_sel),
      .lut_bank_writeback(lut_bank_writeback),
      .lut_write_begin   (lut_write_begin),
      .lut_write_end     (lut_write_end),
      .coef_clear        (coef_clear)
  );

  // Transmit chains
  mtp_tx_pair_t [NumChains-1:0] ref_pairs;

  always_comb begin
    events = '0;
    for (int unsigned c = 0; c < NumChains; c++) begin
      events.underflow[c] = chain_events[c].underflow;
      events.sum_sat[c]   = chain_events[c].sum_sat;
      events.cfr_miss[c]  = chain_events[c].cfr_miss;
      events.clip[c]      = chain_events[c].clip;
      events.hb_sat[c]    = chain_events[c].hb_sat;
      events.dpd_sat[c]   = chain_events[c].dpd_sat;
      events.out_sat[c]   = chain_events[c].out_sat;
    end
  end

  // Pairs of chains. A wide pair takes its carriers on the lead's ports, writes every
  // LUT entry of the wide chain into both halves in the same clock, and selects the
  // partner's LUT bank from the lead.
  localparam int unsigned NumPairs = NumChains / 2;

  logic                       [NumChains-1:0][CarriersPerChain-1:0][31:0] duc_tdata;
  logic                       [NumChains-1:0][CarriersPerChain-1:0]       duc_tvalid;
  logic                       [NumChains-1:0]                             pair_wide;

  mtp_cfr_pkg::mtp_cfr_link_t [NumChains-1:0]                             cfr_link_out;
  mtp_cfr_pkg::mtp_cfr_link_t [NumChains-1:0]                             cfr_link_in;
  mtp_dpd_pkg::mtp_dpd_link_t [NumChains-1:0]                             dpd_link_out;
  mtp_dpd_pkg::mtp_dpd_link_t [NumChains-1:0]                             dpd_link_in;
  mtp_out_pkg::mtp_out_link_t [NumChains-1:0]                             out_link_out;
  mtp_out_pkg::mtp_out_link_t [NumChains-1:0]                             out_link_in;
  logic                       [NumChains-1:0]                             clip_wide;

  for (genvar c = 0; c < NumChains; c++) begin : g_chain_inputs
    if (c % 2 == 1) begin : g_partner
      assign pair_wide[c] = cfg.chain[c-1].wide;
      assign cfr_link_in[c] = cfr_link_out[c-1];
      assign dpd_link_in[c] = dpd_link_out[c-1];
      assign out_link_in[c] = out_link_out[c-1];
      assign duc_tdata[c] = pair_wide[c] ? duc_tdata[c-1] :
          car_tdata[c*CarriersPerChain+:CarriersPerChain];
      assign duc_tvalid[c] = pair_wide[c] ? duc_tvalid[c-1] :
          car_tvalid[c*CarriersPerChain+:CarriersPerChain];
    end else begin : g_lead
      assign pair_wide[c] = (c + 1 < NumChains) && cfg.chain[c].wide;
      if (c + 1 < NumChains) begin : g_paired
        assign cfr_link_in[c] = cfr_link_out[c+1];
        assign dpd_link_in[c] = dpd_link_out[c+1];
        assign out_link_in[c] = out_link_out[c+1];
      end else begin : g_alone
        assign cfr_link_in[c] = '0;
        assign dpd_link_in[c] = '0;
        assign out_link_in[c] = '0;
      end
      assign duc_tdata[c]  = car_tdata[c*CarriersPerChain+:CarriersPerChain];
      assign duc_tvalid[c] = car_tvalid[c*CarriersPerChain+:CarriersPerChain];
    end
  end

  // Ready toward the merge never depends on its valid, so the cross terms make no loop
  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    localparam int unsigned Lead = 2 * p;
    localparam int unsigned Half = 2 * p + 1;

    always_comb begin
      if (pair_wide[Lead]) begin
        chain_lut_valid[Lead] = lut_wr_valid[Lead] && chain_lut_ready[Half];
        chain_lut_valid[Half] = lut_wr_valid[Lead] && chain_lut_ready[Lead];
        lut_wr_ready[Lead]    = chain_lut_ready[Lead] && chain_lut_ready[Half];
        lut_wr_ready[Half]    = 1'b0;
        chain_bank_own[Half]  = lut_bank_own[Lead];
        chain_bank_sel[Half]  = lut_bank_sel[Lead];
      end else begin
        chain_lut_valid[Lead] = lut_wr_valid[Lead];
        chain_lut_valid[Half] = lut_wr_valid[Half];
        lut_wr_ready[Lead]    = chain_lut_ready[Lead];
        lut_wr_ready[Half]    = chain_lut_ready[Half];
        chain_bank_own[Half]  = lut_bank_own[Half];
        chain_bank_sel[Half]  = lut_bank_sel[Half];
      end
      chain_bank_own[Lead] = lut_bank_own[Lead];
      chain_bank_sel[Lead] = lut_bank_sel[Lead];
    end
  end

  if (NumChains % 2 == 1) begin : g_single
    assign chain_lut_valid[NumChains-1] = lut_wr_valid[NumChains-1];
    assign lut_wr_ready[NumChains-1]    = chain_lut_ready[NumChains-1];
    assign chain_bank_own[NumChains-1]  = lut_bank_own[NumChains-1];
    assign chain_bank_sel[NumChains-1]  = lut_bank_sel[NumChains-1];

    // A chain without a pair sends its links nowhere
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_links;
    assign unused_links = ^{
      cfr_link_out[NumChains-1], dpd_link_out[NumChains-1], out_link_out[NumChains-1]
    };
    /* verilator lint_on UNUSEDSIGNAL */
  end

  for (genvar c = 0; c < NumChains; c++) begin : g_chain
    mtp_chain #(
        .Partner(c % 2 == 1)
    ) u_chain (
        .clk             (clk),
        .duc_rst_n       (chain_rst_n[c][RstDuc]),
        .cfr_rst_n       (chain_rst_n[c][RstCfr]),
        .dpd_rst_n       (chain_rst_n[c][RstDpd]),
        .out_rst_n       (chain_rst_n[c][RstOut]),
        .duc_out_of_reset(chain_rst_n[c][RstDucPort]),
        .dpd_out_of_reset(chain_rst_n[c][RstDpdPort]),
        .strobe          (strobe),
        .marker          (marker),
        .chain_cfg       (cfg.chain[c]),
        .car_tdata       (duc_tdata[c]),
        .car_tvalid      (duc_tvalid[c]),
        .car_tready      (car_tready[c*CarriersPerChain+:CarriersPerChain]),
        .pulse_wr_valid  (pulse_wr_valid[c]),
        .pulse_wr_ready  (pulse_wr_ready[c]),
        .pulse_wr        (pulse_wr),
        .lut_wr_valid    (chain_lut_valid[c]),
        .lut_wr_ready    (chain_lut_ready[c]),
        .lut_wr          (lut_wr),
        .lut_bank_own    (chain_bank_own[c]),
        .lut_bank_sel    (chain_bank_sel[c]),
        .ref_pair        (ref_pairs[c]),
        .dac_data        (dac_data[c]),
        .dac_valid       (dac_valid[c]),
        .pa_fault        (pa_fault[c]),
        .pa_clear        (pa_clear[c]),
        .pa_en           (pa_en[c]),
        .pa_ramp         (pa_ramp[c]),
        .pa_status       (pa_status[c]),
        .pa_fault_set    (pa_fault_set[c]),
        .cfr_link_out    (cfr_link_out[c]),
        .cfr_link_in     (cfr_link_in[c]),
        .dpd_link_out    (dpd_link_out[c]),
        .dpd_link_in     (dpd_link_in[c]),
        .out_link_out    (out_link_out[c]),
        .out_link_in     (out_link_in[c]),
        .underflow_event (chain_events[c].underflow),
        .sum_sat_event   (chain_events[c].sum_sat),
        .cfr_miss_event  (chain_events[c].cfr_miss),
        .clip_event      (chain_events[c].clip),
        .clip_wide       (clip_wide[c]),
        .hb_sat_event    (chain_events[c].hb_sat),
        .dpd_sat_event   (chain_events[c].dpd_sat),
        .out_sat_event   (chain_events[c].out_sat)
    );
  end

  // Observation path
  logic                         ref_push_valid;
  mtp_cap_req_t                 ref_push;
  logic                         fb_push_valid;
  mtp_cap_req_t                 fb_push;
  logic         [CapLevelW-1:0] ref_level;
  logic         [CapLevelW-1:0] fb_level;
  logic                         alloc_valid;
  logic                         alloc_ok;
  logic         [ CapSlotW-1:0] alloc_slot;
  logic                         cap_end_valid;
  logic         [ CapSlotW-1:0] cap_end_slot;
  logic                         cap_end_keep;
  logic         [ CapSlots-1:0] slot_free;

  mtp_obs #(
      .NumChains(NumChains)
  ) u_obs (
      .clk           (clk),
      .rst_n         (unit_rst_n[RstObs]),
      .obs_cfg       (cfg.obs),
      .cap_start     (cmd.cap_start),
      .cap_chain     (cmd.cap_chain),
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
      .cap_busy      (cmd_status.cap_busy),
      .cap_done      (cmd_status.cap_done),
      .cap_fail      (cmd_status.cap_fail),
      .cap_discard   (cmd_status.cap_discard),
      .cap_slot      (cmd_status.cap_slot),
      .cap_sat_count (cmd_status.cap_sat_count),
      .cap_drop_count(cmd_status.cap_drop_count),
      .cap_ref_power (cmd_status.cap_ref_power),
      .cap_fb_power  (cmd_status.cap_fb_power),
      .cap_flat      (cmd_status.cap_flat)
  );

  // Slot releases of software and of the coefficient manager. Software releases
  // come at least two clocks apart, so a manager release that meets one waits a
  // clock and never meets the next.
  logic                hold_release_valid;
  logic [CapSlotW-1:0] hold_release_slot;
  logic                release_wait_q;
  logic [CapSlotW-1:0] release_wait_slot_q;

  always_ff @(posedge clk or negedge top_rst_n) begin
    if (!top_rst_n) begin
      release_wait_q      <= 1'b0;
      release_wait_slot_q <= '0;
    end else begin
      release_wait_q <= cmd.slot_release && manager_release_valid;
      if (cmd.slot_release && manager_release_valid) begin
        release_wait_slot_q <= manager_release_slot;
      end
    end
  end

  always_comb begin
    if (cmd.slot_release) begin
      hold_release_valid = 1'b1;
      hold_release_slot  = cmd.slot_release_idx;
    end else if (release_wait_q) begin
      hold_release_valid = 1'b1;
      hold_release_slot  = release_wait_slot_q;
    end else begin
      hold_release_valid = manager_release_valid;
      hold_release_slot  = manager_release_slot;
    end
  end

  // Capture memory and arbiter
  logic                        adapt_req_valid;
  logic                        adapt_req_ready;
  mtp_cap_req_t                adapt_req;
  logic                        adapt_rsp_valid;
  mtp_cap_rsp_t                adapt_rsp;
  logic                        exp_req_valid;
  logic                        exp_req_ready;
  mtp_cap_req_t                exp_req;
  logic                        exp_rsp_valid;
  mtp_cap_rsp_t                exp_rsp;
  logic                        exp_acquire_valid;
  logic         [CapSlotW-1:0] exp_acquire_slot;
  logic                        exp_acquire_ok;
  logic                        exp_release_valid;
  logic         [CapSlotW-1:0] exp_release_slot;

  mtp_cap u_cap (
      .clk               (clk),
      .rst_n             (unit_rst_n[RstCap]),
      .arb_cfg           (cfg.arb),
      .cap_len           (cfg.obs.cap_len),
      .ref_push_valid    (ref_push_valid),
      .ref_push          (ref_push),
      .fb_push_valid     (fb_push_valid),
      .fb_push           (fb_push),
      .ref_level         (ref_level),
      .fb_level          (fb_level),
      .adapt_req_valid   (adapt_req_valid),
      .adapt_req_ready   (adapt_req_ready),
      .adapt_req         (adapt_req),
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
      .exp_acquire_valid (exp_acquire_valid),
      .exp_acquire_slot  (exp_acquire_slot),
      .exp_acquire_ok    (exp_acquire_ok),
      .exp_release_valid (exp_release_valid),
      .exp_release_slot  (exp_release_slot),
      .slot_free         (slot_free),
      .eff_len           (eff_len)
  );

  assign cmd_status.slot_free = slot_free;

  // AXI4 manager: capture export and table import
  mtp_dma #(
      .NumChains(NumChains)
  ) u_dma (
      .clk              (clk),
      .rst_n            (unit_rst_n[RstDma]),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .cmd              (cmd),
      .exp_busy         (cmd_status.exp_busy),
      .exp_done         (cmd_status.exp_done),
      .exp_error        (cmd_status.exp_error),
      .exp_refused      (cmd_status.exp_refused),
      .imp_busy         (cmd_status.imp_busy),
      .imp_done         (cmd_status.imp_done),
      .imp_error        (cmd_status.imp_error),
      .eff_len          (eff_len),
      .exp_req_valid    (exp_req_valid),
      .exp_req_ready    (exp_req_ready),
      .exp_req          (exp_req),
      .exp_rsp_valid    (exp_rsp_valid),
      .exp_rsp          (exp_rsp),
      .exp_acquire_valid(exp_acquire_valid),
      .exp_acquire_slot (exp_acquire_slot),
      .exp_acquire_ok   (exp_acquire_ok),
      .exp_release_valid(exp_release_valid),
      .exp_release_slot (exp_release_slot),
      .pulse_wr_valid   (pulse_wr_valid),
      .pulse_wr_ready   (pulse_wr_ready),
      .pulse_wr         (pulse_wr),
      .lut_wr_valid     (import_lut_valid),
      .lut_wr_ready     (import_lut_ready),
      .lut_wr           (import_lut),
      .coef_wr_valid    (coef_wr_valid),
      .coef_wr_ready    (coef_wr_ready),
      .coef_wr          (coef_wr)
  );

  // LUT writes of the import and of the coefficient manager
  mtp_lut_wr_merge #(
      .NumChains(NumChains)
  ) u_lut_wr_merge (
      .clk          (clk),
      .rst_n        (top_rst_n),
      .import_valid (import_lut_valid),
      .import_ready (import_lut_ready),
      .import_wr    (import_lut),
      .manager_valid(manager_lut_valid),
      .manager_ready(manager_lut_ready),
      .manager_wr   (manager_lut),
      .lut_wr_valid (lut_wr_valid),
      .lut_wr_ready (lut_wr_ready),
      .lut_wr       (lut_wr)
  );

  // Chains absent from this build
  for (genvar c = NumChains; c < MaxChains; c++) begin : g_absent
    assign pa_status[c]    = '0;
    assign pa_fault_set[c] = 1'b0;
  end

  // Time alignment, the adaptation reader of the capture memory
  logic              align_job_valid;
  logic              align_job_ready;
  mtp_job_t          align_job;
  logic              align_abort;
  logic              stream_start;
  logic              stream_valid;
  logic              stream_ready;
  mtp_align_stream_t stream;
  logic              stream_done;
  logic              align_busy;

  mtp_align u_align (
      .clk           (clk),
      .rst_n         (unit_rst_n[RstAlign]),
      .lag_range     (cfg.adapt.lag_range),
      .conf_threshold(cfg.adapt.conf_threshold),
      .job_valid     (align_job_valid),
      .job_ready     (align_job_ready),
      .job           (align_job),
      .abort         (align_abort),
      .result_valid  (align_result_valid),
      .result        (align_result),
      .stream_start  (stream_start),
      .stream_valid  (stream_valid),
      .stream_ready  (stream_ready),
      .stream        (stream),
      .stream_done   (stream_done),
      .req_valid     (adapt_req_valid),
      .req_ready     (adapt_req_ready),
      .req           (adapt_req),
      .rsp_valid     (adapt_rsp_valid),
      .rsp           (adapt_rsp),
      .busy          (align_busy)
  );

  // Adaptation engine
  logic              nmse_valid;
  logic              nmse_ready;
  mtp_align_result_t nmse_req;
  logic              solve_valid;
  logic              solve_ready;
  mtp_solve_req_t    solve_req;
  logic              solve_done;
  mtp_solve_result_t solve_result;
  logic              delta_valid;
  logic              delta_ready;
  mtp_delta_t        delta;
  logic              adapt_abort;
  logic              adapt_busy;

  mtp_adapt u_adapt (
      .clk            (clk),
      .rst_n          (unit_rst_n[RstAdapt]),
      .noise_power    (cfg.adapt.noise_power),
      .pivot_threshold(cfg.adapt.pivot_threshold),
      .lambda         (cfg.adapt.lambda),
      .nmse_valid     (nmse_valid),
      .nmse_ready     (nmse_ready),
      .nmse_req       (nmse_req),
      .nmse_done      (nmse_done),
      .nmse_result    (nmse_result),
      .solve_valid    (solve_valid),
      .solve_ready    (solve_ready),
      .solve_req      (solve_req),
      .stream_start   (stream_start),
      .stream_valid   (stream_valid),
      .stream_ready   (stream_ready),
      .stream         (stream),
      .stream_done    (stream_done),
      .delta_valid    (delta_valid),
      .delta_ready    (delta_ready),
      .delta          (delta),
      .solve_done     (solve_done),
      .solve_result   (solve_result),
      .abort          (adapt_abort),
      .busy           (adapt_busy)
  );

  // Coefficient manager and job controller
  logic           [NumChains-1:0][7:0] adapt_mu;
  mtp_basis_cfg_t [NumChains-1:0]      basis;
  logic           [NumChains-1:0]      lut_bank_cfg;
  logic           [NumChains-1:0]      pa_fault_latched;

  always_comb begin
    for (int unsigned c = 0; c < NumChains; c++) begin
      adapt_mu[c]         = cfg.chain[c].adapt.mu;
      basis[c].order      = cfg.chain[c].adapt.order;
      basis[c].cross_d    = cfg.chain[c].dpd.cross_d;
      basis[c].cross_e    = cfg.chain[c].dpd.cross_e;
      lut_bank_cfg[c]     = cfg.chain[c].dpd.lut_bank;
      pa_fault_latched[c] = pa_status[c][0];
    end
  end

  mtp_coef #(
      .NumChains(NumChains)
  ) u_coef (
      .clk               (clk),
      .rst_n             (unit_rst_n[RstCoef]),
      .adapt_enable      (adapt_enable),
      .mu                (adapt_mu),
      .basis             (basis),
      .lut_bank_cfg      (lut_bank_cfg),
      .tx_change         (tx_change),
      .pa_fault          (pa_fault_latched),
      .unfreeze          (unfreeze),
      .clear             (coef_clear),
      .judge_scatter     (cfg.adapt.judge_scatter),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job               (job),
      .job_abort         (job_abort),
      .job_end_valid     (job_end_valid),
      .job_end_chain     (job_end_chain),
      .job_end           (job_end),
      .job_end_cause     (job_end_cause),
      .slot_release_valid(manager_release_valid),
      .slot_release_slot (manager_release_slot),
      .job_busy          (job_busy),
      .job_chain         (job_chain),
      .job_step          (job_step),
      .align_job_valid   (align_job_valid),
      .align_job_ready   (align_job_ready),
      .align_job         (align_job),
      .align_abort       (align_abort),
      .align_result_valid(align_result_valid),
      .align_result      (align_result),
      .nmse_valid        (nmse_valid),
      .nmse_ready        (nmse_ready),
      .nmse_req          (nmse_req),
      .nmse_done         (nmse_done),
      .nmse_result       (nmse_result),
      .solve_valid       (solve_valid),
      .solve_ready       (solve_ready),
      .solve_req         (solve_req),
      .solve_done        (solve_done),
      .solve_result      (solve_result),
      .delta_valid       (delta_valid),
      .delta_ready       (delta_ready),
      .delta             (delta),
      .adapt_abort       (adapt_abort),
      .lut_wr_valid      (manager_lut_valid),
      .lut_wr_ready      (manager_lut_ready),
      .lut_wr            (manager_lut),
      .lut_bank_own      (lut_bank_own),
      .lut_bank_sel      (lut_bank_sel),
      .lut_bank_writeback(lut_bank_writeback),
      .lut_write_begin   (lut_write_begin),
      .lut_write_end     (lut_write_end),
      .coef_wr_valid     (coef_wr_valid),
      .coef_wr_ready     (coef_wr_ready),
      .coef_wr           (coef_wr),
      .coef_rd_chain     (coef_rd_chain),
      .coef_rd_set       (coef_rd_set),
      .coef_rd_index     (coef_rd_index),
      .coef_rd_data      (coef_rd_data),
      .status            (coef_status)
  );

  // Outputs that no unit reads in every build: the busy flags, the job end cause
  // (shown in CH_ADAPT_STATUS through the manager's status), the bank use, the
  // clears of absent chains and the wide bits of a build without pairs. The clipper's
  // wide bit is left open because the configuration unit moves the clip count of a
  // pair to the lead at a fixed delay after the marker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_status;
  assign unused_status = ^{
    align_busy, adapt_busy, job_end_cause, bank_use, pa_clear, pair_wide, clip_wide
  };
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // The configuration unit refuses LUT imports to a wide partner, and the manager never
  // adapts one
  for (genvar p = 0; p < NumPairs; p++) begin : g_pair_check
    a_partner_lut_idle :
    assert property (@(posedge clk) disable iff (!top_rst_n)
      pair_wide[2*p] |-> !lut_wr_valid[2*p+1]);

    // The formal pair proofs hold the same of the register file's view
    a_pair_same_slice :
    assert property (@(posedge clk) disable iff (!top_rst_n)
      pair_wide[2*p] |-> cfg.chain[2*p+1] == cfg.chain[2*p]);

    a_pair_lut_both :
    assert property (@(posedge clk) disable iff (!top_rst_n)
      pair_wide[2*p] && lut_wr_valid[2*p] && lut_wr_ready[2*p]
      |-> chain_lut_valid[2*p] && chain_lut_valid[2*p+1]
      && chain_lut_ready[2*p] && chain_lut_ready[2*p+1]);
  end

  // Pair checks of the register file
  // These restate the pair proofs of the register file on the raw structs, so that they do
  // not lean on the register file's own view of the lead's slice.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mtp_chain_cfg_t raw_slice(mtp_cfg_t raw, int unsigned ch);
    return (ch % 2 == 1 && raw.chain[ch-ch%2].wide) ? raw.chain[ch-ch%2] : raw.chain[ch];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  mtp_cfg_t             cfg_raw;
  mtp_cfg_t             cfg_pending_raw;
  logic                 cfg_pending;
  logic                 imp_busy;
  logic                 imp_pulse;
  logic                 imp_lut;
  logic [ChainIdxW-1:0] imp_chain;
  logic                 imp_bank;

  assign cfg_raw = u_cfg.u_commit.cfg_q;
  assign cfg_pending_raw = u_cfg.u_commit.pending_cfg_q;
  assign cfg_pending = u_cfg.u_commit.pending_q;
  assign imp_busy = u_cfg.u_banks.imp_busy_q;
  assign imp_pulse = imp_busy && u_cfg.u_banks.imp_target_q == ImportPulse;
  assign imp_lut = imp_busy && u_cfg.u_banks.imp_target_q == ImportLut;
  assign imp_chain = u_cfg.u_banks.imp_chain_q;
  assign imp_bank = u_cfg.u_banks.imp_bank_q;

  // Banks each chain selects or is about to select, the partner of a wide pair with the
  // lead's owned select
  logic [NumChains-1:0][1:0] pulse_used;
  logic [NumChains-1:0][1:0] lut_used;
  logic [NumChains-1:0]      own_live;
  logic [NumChains-1:0]      own_bank_live;

  always_comb begin
    for (int unsigned c = 0; c < NumChains; c++) begin
      own_live[c] = chain_bank_own[c];
      own_bank_live[c] = chain_bank_sel[c];
      for (int unsigned b = 0; b < 2; b++) begin
        pulse_used[c][b] = raw_slice(cfg_raw, c).cfr.pulse_bank == 1'(b) ||
            (cfg_pending && raw_slice(cfg_pending_raw, c).cfr.pulse_bank == 1'(b));
        lut_used[c][b] = raw_slice(cfg_raw, c).dpd.lut_bank == 1'(b) ||
            (own_live[c] && own_bank_live[c] == 1'(b)) ||
            (cfg_pending && raw_slice(cfg_pending_raw, c).dpd.lut_bank == 1'(b));
      end
    end
  end

  a_pulse_import_unused :
  assert property (@(posedge clk) disable iff (!top_rst_n)
    imp_pulse && 32'(imp_chain) < NumChains |-> !pulse_used[imp_chain][imp_bank]);

  a_lut_import_unused :
  assert property (@(posedge clk) disable iff (!top_rst_n)
    imp_lut && 32'(imp_chain) < NumChains |-> !lut_used[imp_chain][imp_bank]);

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair_cfg_check
    localparam int unsigned Lead = 2 * p;
    localparam int unsigned Half = 2 * p + 1;

    logic adapting;

    assign adapting = cfg_raw.chain[Lead].wide || (cfg_pending && cfg_pending_raw.chain[Lead].wide);

    a_pair_same_banks :
    assert property (@(posedge clk) disable iff (!top_rst_n)
      cfg_raw.chain[Lead].wide |-> cfg.chain[Half].wide
      && cfg.chain[Half].cfr.pulse_bank == cfg_raw.chain[Lead].cfr.pulse_bank
      && cfg.chain[Lead].cfr.pulse_bank == cfg_raw.chain[Lead].cfr.pulse_bank
      && cfg.chain[Half].dpd.lut_bank == cfg.chain[Lead].dpd.lut_bank);

    a_pair_same_select :
    assert property (@(posedge clk) disable iff (!top_rst_n)
      cfg_raw.chain[Lead].wide |-> own_live[Half] == own_live[Lead]
      && (own_live[Half] ? own_bank_live[Half] : cfg.chain[Half].dpd.lut_bank)
      == (own_live[Lead] ? own_bank_live[Lead] : cfg.chain[Lead].dpd.lut_bank));

    a_partner_not_owned :
    assert property (@(posedge clk) disable iff (!top_rst_n) adapting |-> !lut_bank_own[Half]);

    a_table_import_not_partner :
    assert property (@(posedge clk) disable iff (!top_rst_n)
      imp_busy && !imp_pulse && imp_chain == ChainIdxW'(Half) |-> !adapting);

    a_lut_import_both_halves :
    assert property (@(posedge clk) disable iff (!top_rst_n)
      imp_lut && imp_chain == ChainIdxW'(Lead) && cfg_raw.chain[Lead].wide
      |-> u_cfg.u_banks.imp_mirror_q && !u_cfg.lut_valid[Half][imp_bank] && !lut_used[Half][imp_bank]);
  end

  // Pair checks of the predistorters
  for (genvar p = 0; p < NumPairs; p++) begin : g_pair_dpd_check
    localparam int unsigned Lead = 2 * p;
    localparam int unsigned Half = 2 * p + 1;
    localparam int unsigned ReadStage = MagLatency + 1 + mtp_dpd_pkg::BranchBankLead;
    localparam int unsigned ActDepth = MagLatency + 1 + mtp_dpd_pkg::BranchDepth + 5;

    logic dpd_rst_n;

    assign dpd_rst_n = chain_rst_n[Lead][RstDpd] && chain_rst_n[Half][RstDpd];

    for (genvar s = 0; s < ActDepth; s++) begin : g_stage
      a_pair_dpd_mode :
      assert property (@(posedge clk) disable iff (!dpd_rst_n)
        g_chain[Half].u_chain.u_dpd.stage_wide[s] == g_chain[Lead].u_chain.u_dpd.stage_wide[s]);

      a_pair_dpd_bank :
      assert property (@(posedge clk) disable iff (!dpd_rst_n)
        g_chain[Lead].u_chain.u_dpd.stage_wide[s] |->
        g_chain[Half].u_chain.u_dpd.stage_cfg[s].lut_bank
        == g_chain[Lead].u_chain.u_dpd.stage_cfg[s].lut_bank);
    end

    // A write landing in either half misses the bank of every wide pair up to the read stage
    for (genvar s = 0; s <= ReadStage; s++) begin : g_write
      a_pair_dpd_write_unused_lead :
      assert property (@(posedge clk) disable iff (!dpd_rst_n)
        g_chain[Lead].u_chain.u_dpd.wr_valid_q && g_chain[Lead].u_chain.u_dpd.stage_wide[s]
        |-> g_chain[Lead].u_chain.u_dpd.wr_bank_q != g_chain[Lead].u_chain.u_dpd.stage_cfg[s].lut_bank
        && g_chain[Lead].u_chain.u_dpd.wr_bank_q != g_chain[Half].u_chain.u_dpd.stage_cfg[s].lut_bank);

      a_pair_dpd_write_unused_half :
      assert property (@(posedge clk) disable iff (!dpd_rst_n)
        g_chain[Half].u_chain.u_dpd.wr_valid_q && g_chain[Lead].u_chain.u_dpd.stage_wide[s]
        |-> g_chain[Half].u_chain.u_dpd.wr_bank_q != g_chain[Lead].u_chain.u_dpd.stage_cfg[s].lut_bank
        && g_chain[Half].u_chain.u_dpd.wr_bank_q != g_chain[Half].u_chain.u_dpd.stage_cfg[s].lut_bank);
    end
  end

  // Pair checks of the CFR stages
  for (genvar p = 0; p < NumPairs; p++) begin : g_pair_cfr_check
    localparam int unsigned Lead = 2 * p;
    localparam int unsigned Half = 2 * p + 1;

    logic cfr_rst_n;

    assign cfr_rst_n = chain_rst_n[Lead][RstCfr] && chain_rst_n[Half][RstCfr];

    for (genvar s = 0; s < CfrStages; s++) begin : g_stage
      logic wide_both;
      logic [1:0] lead_written;
      logic [1:0] half_written;

      assign wide_both = g_chain[Lead].u_chain.u_cfr.g_stage[s].u_stage.wide_q
          && g_chain[Half].u_chain.u_cfr.g_stage[s].u_stage.wide_q;
      assign lead_written = g_chain[Lead].u_chain.u_cfr.g_stage[s].u_pulse_store.ram_we;
      assign half_written = g_chain[Half].u_chain.u_cfr.g_stage[s].u_pulse_store.ram_we;

      a_pair_cfr_mode :
      assert property (@(posedge clk) disable iff (!cfr_rst_n)
        g_chain[Half].u_chain.u_cfr.g_stage[s].u_stage.wide_q
        == g_chain[Lead].u_chain.u_cfr.g_stage[s].u_stage.wide_q);

      a_pair_cfr_bank :
      assert property (@(posedge clk) disable iff (!cfr_rst_n)
        wide_both |-> g_chain[Half].u_chain.u_cfr.g_stage[s].u_stage.pulse_bank_q
        == g_chain[Lead].u_chain.u_cfr.g_stage[s].u_stage.pulse_bank_q);

      // A write into one half misses the bank that the other half of a wide pair applies
      a_pair_cfr_write_unused :
      assert property (@(posedge clk) disable iff (!cfr_rst_n)
        wide_both |->
        !lead_written[g_chain[Half].u_chain.u_cfr.g_stage[s].u_stage.pulse_bank_q]
        && !half_written[g_chain[Lead].u_chain.u_cfr.g_stage[s].u_stage.pulse_bank_q]);

      // The stage lets go of a bank under import only when a marker arrives, so a pulse
      // import into the bank that a half applies must have a marker on its way
      a_pair_import_not_applied :
      assert property (@(posedge clk) disable iff (!cfr_rst_n)
        imp_pulse && !u_cfg.u_commit.busy && !u_cfg.u_commit.marker
        && (imp_chain == ChainIdxW'(Lead) || imp_chain == ChainIdxW'(Half))
        |-> (imp_chain == ChainIdxW'(Lead)
            ? g_chain[Lead].u_chain.u_cfr.g_stage[s].u_stage.pulse_bank_q
            : g_chain[Half].u_chain.u_cfr.g_stage[s].u_stage.pulse_bank_q) != imp_bank);

      // Both halves latch the bank of a wide pulse when the generator pair is allocated
      for (genvar g = 0; g < CfrGenerators; g++) begin : g_gen
        a_pair_alloc_bank :
        assert property (@(posedge clk) disable iff (!cfr_rst_n)
          wide_both && g_chain[Lead].u_chain.u_cfr.g_stage[s].u_stage.alloc_q[g]
          && g_chain[Half].u_chain.u_cfr.g_stage[s].u_stage.alloc_q[g]
          |-> g_chain[Half].u_chain.u_cfr.g_stage[s].u_stage.g_gen[g].u_gen.pend_bank_q
          == g_chain[Lead].u_chain.u_cfr.g_stage[s].u_stage.g_gen[g].u_gen.pend_bank_q);
      end
    end
  end
`endif

endmodule
