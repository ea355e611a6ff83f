// Shared types, sizes and the configuration struct of the DFE
package mtp_pkg;

  // Sizes
  localparam int unsigned MaxChains = 4;
  localparam int unsigned MaxPairs = MaxChains / 2;
  localparam int unsigned CarriersPerChain = 2;
  localparam int unsigned ChainIdxW = 2;
  localparam int unsigned SampleW = 16;
  localparam int unsigned FeedbackW = 14;
  localparam int unsigned CfrStages = 3;
  localparam int unsigned CfrGenerators = 8;
  localparam int unsigned PulseTaps = 255;
  localparam int unsigned PulseRows = 32;
  localparam int unsigned PulseRowW = 256;
  localparam int unsigned PulseCentre = 127;
  localparam int unsigned PulseHalfW = 7;
  localparam int unsigned DpdBranches = 8;
  localparam int unsigned DpdMemBranches = 4;
  localparam int unsigned LutEntries = 64;
  localparam int unsigned LutIdxW = 6;
  localparam int unsigned MaxCoefs = 24;
  localparam int unsigned BwClassW = 2;
  localparam int unsigned NcoW = 32;
  localparam int unsigned GainW = 16;

  // Capture memory
  localparam int unsigned CapWordW = 256;
  localparam int unsigned CapWords = 2048;
  localparam int unsigned CapAddrW = 11;
  localparam int unsigned CapRequesters = 4;
  localparam int unsigned CapSamplesPerRegion = 8192;
  localparam int unsigned CapSlotW = 2;
  localparam int unsigned CapLenW = 2;
  localparam int unsigned CapSlots = 4;
  localparam int unsigned CapFifoDepth = 4;
  localparam int unsigned CapLevelW = 3;
  localparam int unsigned CapReadLatency = 3;

  // Arbiter requester indices
  localparam int unsigned ReqRef = 0;
  localparam int unsigned ReqFb = 1;
  localparam int unsigned ReqAdapt = 2;
  localparam int unsigned ReqExport = 3;
  localparam int unsigned ArbWindowW = 13;
  localparam int unsigned ArbBudgetW = 13;
  localparam int unsigned ArbWeightW = 4;

  // AXI4 manager
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiLenW = 8;

  // APB
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;

  // Fixed transmit latency budget, in clocks
  localparam int unsigned LatDuc = 16;
  localparam int unsigned LatCfrStage = 192;
  localparam int unsigned LatCfrClip = 40;
  localparam int unsigned LatCfr = CfrStages * LatCfrStage + LatCfrClip;
  localparam int unsigned LatHb = 16;
  localparam int unsigned LatDpd = 32;
  localparam int unsigned LatOut = 8;
  localparam int unsigned LatTotal = LatDuc + LatCfr + LatHb + LatDpd + LatOut;

  // Samples
  typedef logic signed [SampleW-1:0] mtp_rail_t;

  typedef struct packed {
    mtp_rail_t q;
    mtp_rail_t i;
  } mtp_iq_t;

  // Sample 0 is the earlier one
  typedef struct packed {
    mtp_iq_t s1;
    mtp_iq_t s0;
  } mtp_pair_t;

  typedef struct packed {
    logic signed [FeedbackW-1:0] q;
    logic signed [FeedbackW-1:0] i;
  } mtp_fb_iq_t;

  typedef struct packed {
    mtp_fb_iq_t s1;
    mtp_fb_iq_t s0;
  } mtp_fb_pair_t;

  // Transmit stream, one sample per clock, with the commit marker
  typedef struct packed {
    logic    marker;
    mtp_iq_t s;
  } mtp_tx_sample_t;

  // Transmit stream, one pair per clock, with the commit marker
  typedef struct packed {
    logic      marker;
    mtp_pair_t p;
  } mtp_tx_pair_t;

  // Configuration fields
  typedef struct packed {
    logic                enable;
    logic [BwClassW-1:0] bw_class;
    logic [NcoW-1:0]     nco_fcw;
    logic [GainW-1:0]    gain;
  } mtp_carrier_cfg_t;

  typedef struct packed {
    logic [SampleW-1:0] threshold;
    logic [2:0]         win_half;
  } mtp_cfr_stage_cfg_t;

  typedef struct packed {
    logic [1:0]                         stages;
    mtp_cfr_stage_cfg_t [CfrStages-1:0] stage;
    logic                               clip_enable;
    logic [SampleW-1:0]                 clip_threshold;
    logic                               pulse_bank;
    logic [1:0][PulseHalfW-1:0]         pulse_half;
  } mtp_cfr_cfg_t;

  typedef struct packed {
    logic                           bypass;
    logic                           lut_bank;
    logic [DpdBranches-1:0]         branch_en;
    logic [DpdMemBranches-1:0][1:0] cross_d;
    logic [DpdMemBranches-1:0][1:0] cross_e;
  } mtp_dpd_cfg_t;

  typedef struct packed {
    logic [GainW-1:0] gain;
    logic [GainW-1:0] ramp_step;
    logic [3:0]       avg_window_log2;
    logic [31:0]      avg_threshold;
    logic [31:0]      peak_threshold;
    logic             protect_enable;
  } mtp_out_cfg_t;

  typedef struct packed {
    logic                        enable;
    logic [23:0]                 interval;
    logic [DpdBranches-1:0][2:0] order;
    logic [7:0]                  mu;
  } mtp_adapt_chain_cfg_t;

  // A chain of a wide pair sees wide set, and the partner sees the lead's slice
  typedef struct packed {
    logic                                    enable;
    logic                                    wide;
    mtp_carrier_cfg_t [CarriersPerChain-1:0] carrier;
    mtp_cfr_cfg_t                            cfr;
    mtp_dpd_cfg_t                            dpd;
    mtp_out_cfg_t                            out;
    mtp_adapt_chain_cfg_t                    adapt;
  } mtp_chain_cfg_t;

  typedef struct packed {
    logic [11:0] settle;
    logic [CapLenW-1:0] cap_len;
    logic [15:0] flat_len;
    logic [15:0] sat_limit;
    logic [15:0] drop_limit;
    logic [15:0] ratio_lo;
    logic [15:0] ratio_hi;
    logic [3:0] dc_shift;
  } mtp_obs_cfg_t;

  typedef struct packed {
    logic [9:0]  lag_range;
    logic [15:0] conf_threshold;
    logic [31:0] pivot_threshold;
    logic [31:0] lambda;
    logic [31:0] noise_power;
    logic [31:0] judge_scatter;
  } mtp_adapt_cfg_t;

  typedef struct packed {
    logic [ArbWindowW-1:0]                    window;
    logic [CapRequesters-1:0][ArbBudgetW-1:0] budget;
    logic [CapRequesters-1:0][ArbWeightW-1:0] weight;
  } mtp_arb_cfg_t;

  // The one configuration struct
  typedef struct packed {
    mtp_chain_cfg_t [MaxChains-1:0] chain;
    mtp_obs_cfg_t                   obs;
    mtp_adapt_cfg_t                 adapt;
    mtp_arb_cfg_t                   arb;
  } mtp_cfg_t;

  // Capture memory port
  typedef struct packed {
    logic                write;
    logic [CapAddrW-1:0] addr;
    logic [CapWordW-1:0] wdata;
  } mtp_cap_req_t;

  typedef struct packed {logic [CapWordW-1:0] rdata;} mtp_cap_rsp_t;

  // Adaptation job
  typedef struct packed {
    logic [ChainIdxW-1:0] chain;
    logic [CapSlotW-1:0]  slot;
    logic [CapLenW-1:0]   cap_len;
    logic                 software;
    logic                 cap_fail;
  } mtp_job_t;

  // Adaptation sizes
  localparam int unsigned FpW = 32;
  localparam int unsigned LagW = 10;
  localparam int unsigned MaxLags = 512;
  localparam int unsigned CorrLanes = 16;
  localparam int unsigned AlignWindow = 1024;
  localparam int unsigned PhaseW = 7;
  localparam int unsigned ConfW = 16;
  localparam int unsigned AccW = 48;
  localparam int unsigned CoefIdxW = 5;
  localparam int unsigned OrderW = 3;
  localparam int unsigned TermCountW = 14;
  localparam int unsigned GramLanes = 16;

  // IEEE single and a complex pair of them
  typedef logic [FpW-1:0] mtp_fp_t;

  typedef struct packed {
    mtp_fp_t im;
    mtp_fp_t re;
  } mtp_cfp_t;

  // Why a job was rejected
  typedef enum logic [2:0] {
    CauseNone       = 3'd0,
    CauseCapture    = 3'd1,
    CauseConfidence = 3'd2,
    CauseDelayStep  = 3'd3,
    CausePivot      = 3'd4,
    CauseRollback   = 3'd5
  } mtp_cause_e;

  // How a job ended
  typedef enum logic [2:0] {
    EndUpdate  = 3'd0,
    EndReject  = 3'd1,
    EndMeasure = 3'd2,
    EndHold    = 3'd3,
    EndAbort   = 3'd4,
    EndRefused = 3'd5
  } mtp_job_end_e;

  // Alignment result, one per accepted job
  typedef struct packed {
    logic [ChainIdxW-1:0]      chain;
    logic [CapSlotW-1:0]       slot;
    logic                      aborted;
    mtp_cause_e                cause;
    logic [LagW-1:0]           lag;
    logic [LagW-1:0]           lag_end;
    logic signed [PhaseW-1:0]  phase;
    logic [ConfW-1:0]          conf;
    logic [ConfW-1:0]          conf_end;
    logic signed [AccW-1:0]    syu_re;
    logic signed [AccW-1:0]    syu_im;
    logic [AccW-1:0]           suu;
    logic [AccW-1:0]           syy;
    logic [TermCountW-1:0]     count;
  } mtp_align_result_t;

  // Aligned sample stream from alignment to the basis generator
  typedef struct packed {
    logic    last;
    logic    term;
    mtp_iq_t u;
    mtp_iq_t y;
  } mtp_align_stream_t;

  // Basis layout of one chain
  typedef struct packed {
    logic [DpdBranches-1:0][OrderW-1:0] order;
    logic [DpdMemBranches-1:0][1:0]     cross_d;
    logic [DpdMemBranches-1:0][1:0]     cross_e;
  } mtp_basis_cfg_t;

  // NMSE stage result
  typedef struct packed {
    logic     aborted;
    mtp_fp_t  nmse;
    mtp_fp_t  sigma;
    mtp_cfp_t gain;
  } mtp_nmse_result_t;

  // Solve request and result
  typedef struct packed {
    logic [ChainIdxW-1:0] chain;
    mtp_basis_cfg_t       basis;
    mtp_cfp_t             gain;
  } mtp_solve_req_t;

  typedef struct packed {
    logic       aborted;
    mtp_cause_e cause;
  } mtp_solve_result_t;

  // One coefficient step, streamed in index order
  typedef struct packed {
    logic                 last;
    logic [CoefIdxW-1:0]  index;
    mtp_cfp_t             value;
  } mtp_delta_t;

  // Coefficient import write, one complex coefficient
  typedef struct packed {
    logic [ChainIdxW-1:0] chain;
    logic [CoefIdxW-1:0]  index;
    mtp_cfp_t             value;
  } mtp_coef_wr_t;

  // Job steps, as ADAPT_STATUS shows them
  typedef enum logic [2:0] {
    StepIdle    = 3'd0,
    StepAlign   = 3'd1,
    StepNmse    = 3'd2,
    StepJudge   = 3'd3,
    StepSolve   = 3'd4,
    StepUpdate  = 3'd5
  } mtp_job_step_e;

  // Per-chain adaptation state for the registers
  typedef struct packed {
    logic         frozen;
    logic         hold;
    logic         baseline;
    logic         trial;
    logic         active_bank;
    logic         good_bank;
    logic [1:0]   rejects;
    mtp_cause_e   last_cause;
    mtp_job_end_e last_end;
    logic [15:0]  jobs;
    logic [15:0]  updates;
    logic [15:0]  reject_total;
    logic [15:0]  aborts;
    mtp_fp_t      nmse;
    mtp_fp_t      baseline_nmse;
  } mtp_coef_status_t;

  // Pipeline depths of the floating-point units
  localparam int unsigned FpAddLatency = 4;
  localparam int unsigned FpMulLatency = 3;
  localparam int unsigned FpRsqrtLatency = 16;

  // LUT write, one complex entry of one branch
  typedef struct packed {
    logic [ChainIdxW-1:0]           chain;
    logic                           bank;
    logic [$clog2(DpdBranches)-1:0] branch;
    logic [LutIdxW-1:0]             entry;
    mtp_iq_t                        gain;
  } mtp_lut_wr_t;

  // Pulse store write, one row of eight taps
  typedef struct packed {
    logic [ChainIdxW-1:0]         chain;
    logic                         bank;
    logic [$clog2(PulseRows)-1:0] row;
    logic [PulseRowW-1:0]         data;
  } mtp_pulse_wr_t;

  // AXI4 channels
  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [AxiLenW-1:0]  len;
    logic [2:0]          size;
    logic [1:0]          burst;
  } mtp_axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } mtp_axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } mtp_axi_b_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } mtp_axi_r_t;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;

  // Pipeline depths of the shared arithmetic units
  localparam int unsigned MagLatency = 10;
  localparam int unsigned RecipLatency = 17;

  // Transmit events, increments per clock, counted by the register file
  typedef struct packed {
    logic [MaxChains-1:0][CarriersPerChain-1:0] underflow;
    logic [MaxChains-1:0]                       sum_sat;
    logic [MaxChains-1:0][CfrStages-1:0]        cfr_miss;
    logic [MaxChains-1:0]                       clip;
    logic [MaxChains-1:0]                       hb_sat;
    logic [MaxChains-1:0][1:0]                  dpd_sat;
    logic [MaxChains-1:0][1:0]                  out_sat;
  } mtp_event_t;

  // Banks selected by the committed or pending configuration, and by the
  // configuration still draining behind an in-flight marker
  typedef struct packed {
    logic [MaxChains-1:0][1:0] pulse_selected;
    logic [MaxChains-1:0][1:0] pulse_draining;
    logic [MaxChains-1:0][1:0] lut_selected;
    logic [MaxChains-1:0][1:0] lut_draining;
  } mtp_bank_use_t;

  // Import targets
  typedef enum logic [1:0] {
    ImportPulse = 2'd0,
    ImportLut   = 2'd1,
    ImportCoef  = 2'd2
  } mtp_import_target_e;

  // Commands from the register file, each start a one-clock pulse
  typedef struct packed {
    logic                 cap_start;
    logic [ChainIdxW-1:0] cap_chain;
    logic                 slot_release;
    logic [CapSlotW-1:0]  slot_release_idx;
    logic                 exp_start;
    logic [CapSlotW-1:0]  exp_slot;
    logic                 exp_ref;
    logic                 exp_fb;
    logic [AxiAddrW-1:0]  exp_addr;
    logic                 imp_start;
    mtp_import_target_e   imp_target;
    logic [ChainIdxW-1:0] imp_chain;
    logic                 imp_bank;
    logic [AxiAddrW-1:0]  imp_addr;
  } mtp_cmd_t;

  // Status back to the register file; done and error fields are one-clock pulses
  typedef struct packed {
    logic                cap_busy;
    logic                cap_done;
    logic                cap_fail;
    logic                cap_discard;
    logic [CapSlotW-1:0] cap_slot;
    logic [15:0]         cap_sat_count;
    logic [15:0]         cap_drop_count;
    logic [47:0]         cap_ref_power;
    logic [47:0]         cap_fb_power;
    logic                cap_flat;
    logic [3:0]          slot_free;
    logic                exp_busy;
    logic                exp_done;
    logic                exp_error;
    logic                exp_refused;
    logic                imp_busy;
    logic                imp_done;
    logic                imp_error;
  } mtp_cmd_status_t;

endpackage
