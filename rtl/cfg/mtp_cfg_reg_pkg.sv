// Register addresses and shadow register views of the configuration unit
package mtp_cfg_reg_pkg;
  import mtp_pkg::*;

  typedef logic [ApbAddrW-1:0] addr_t;
  typedef logic [ApbDataW-1:0] word_t;

  // Block identification
  localparam logic [15:0] IdIdent = 16'h4d44;
  localparam logic [7:0] IdVersion = 8'h01;

  // Address regions
  localparam int unsigned RegionW = 8;
  localparam logic [RegionW-1:0] RegionGlobal = 8'h00;
  localparam logic [RegionW-1:0] RegionCommand = 8'h01;
  localparam logic [RegionW-1:0] RegionEvent = 8'h04;
  localparam logic [RegionW-1:0] RegionShadow = 8'h20;
  localparam logic [5:0] RegionChain = 6'b0001_00;

  // Global registers, word index in RegionGlobal
  localparam int unsigned WordW = 6;
  typedef logic [WordW-1:0] word_idx_t;
  localparam word_idx_t WordId = 6'h00;
  localparam word_idx_t WordCommit = 6'h01;
  localparam word_idx_t WordCommitStatus = 6'h02;
  localparam word_idx_t WordStrobeCount = 6'h03;
  localparam word_idx_t WordCommitStamp = 6'h04;
  localparam word_idx_t WordBankValid = 6'h05;
  localparam word_idx_t WordIrqRaw = 6'h06;
  localparam word_idx_t WordIrqStatus = 6'h07;
  localparam word_idx_t WordIrqEnable = 6'h08;
  localparam word_idx_t WordPaStatus = 6'h09;
  localparam word_idx_t WordPaClear = 6'h0a;

  // Command registers, word index in RegionCommand
  localparam word_idx_t WordCapStart = 6'h00;
  localparam word_idx_t WordSlotRelease = 6'h01;
  localparam word_idx_t WordExpAddrLo = 6'h02;
  localparam word_idx_t WordExpAddrHi = 6'h03;
  localparam word_idx_t WordExpStart = 6'h04;
  localparam word_idx_t WordImpAddrLo = 6'h05;
  localparam word_idx_t WordImpAddrHi = 6'h06;
  localparam word_idx_t WordImpStart = 6'h07;
  localparam word_idx_t WordCapStatus = 6'h08;
  localparam word_idx_t WordCapCounts = 6'h09;
  localparam word_idx_t WordCapRefPowerLo = 6'h0a;
  localparam word_idx_t WordCapRefPowerHi = 6'h0b;
  localparam word_idx_t WordCapFbPowerLo = 6'h0c;
  localparam word_idx_t WordCapFbPowerHi = 6'h0d;
  localparam word_idx_t WordExpStatus = 6'h0e;
  localparam word_idx_t WordImpStatus = 6'h0f;

  // Event counters, word index in a chain's 16-word slice of RegionEvent
  localparam int unsigned EventWordW = 4;
  localparam int unsigned EventsPerChain = 10;
  typedef logic [EventWordW-1:0] event_idx_t;
  localparam event_idx_t EventUnderflow0 = 4'h0;
  localparam event_idx_t EventUnderflow1 = 4'h1;
  localparam event_idx_t EventSumSat = 4'h2;
  localparam event_idx_t EventCfrMiss0 = 4'h3;
  localparam event_idx_t EventCfrMiss1 = 4'h4;
  localparam event_idx_t EventCfrMiss2 = 4'h5;
  localparam event_idx_t EventClip = 4'h6;
  localparam event_idx_t EventHbSat = 4'h7;
  localparam event_idx_t EventDpdSat = 4'h8;
  localparam event_idx_t EventOutSat = 4'h9;

  // Chain shadow registers, word index in a chain's 64-word block
  localparam word_idx_t WordChCtrl = 6'h00;
  localparam word_idx_t WordChCar0Ctrl = 6'h04;
  localparam word_idx_t WordChCar0Nco = 6'h05;
  localparam word_idx_t WordChCar0Gain = 6'h06;
  localparam word_idx_t WordChCar1Ctrl = 6'h08;
  localparam word_idx_t WordChCar1Nco = 6'h09;
  localparam word_idx_t WordChCar1Gain = 6'h0a;
  localparam word_idx_t WordChCfrCtrl = 6'h0c;
  localparam word_idx_t WordChCfrClip = 6'h0d;
  localparam word_idx_t WordChCfrStage0 = 6'h0e;
  localparam word_idx_t WordChCfrStage1 = 6'h0f;
  localparam word_idx_t WordChCfrStage2 = 6'h10;
  localparam word_idx_t WordChCfrPulse = 6'h11;
  localparam word_idx_t WordChDpdCtrl = 6'h14;
  localparam word_idx_t WordChDpdCross = 6'h15;
  localparam word_idx_t WordChOutGain = 6'h18;
  localparam word_idx_t WordChOutRamp = 6'h19;
  localparam word_idx_t WordChOutCtrl = 6'h1a;
  localparam word_idx_t WordChOutAvgThreshold = 6'h1b;
  localparam word_idx_t WordChOutPeakThreshold = 6'h1c;
  localparam word_idx_t WordChAdaptCtrl = 6'h20;
  localparam word_idx_t WordChAdaptInterval = 6'h21;
  localparam word_idx_t WordChAdaptOrder = 6'h22;
  localparam word_idx_t WordChAdaptStatus = 6'h23;
  localparam word_idx_t WordChAdaptCount = 6'h24;
  localparam word_idx_t WordChAdaptRejects = 6'h25;
  localparam word_idx_t WordChAdaptNmse = 6'h26;
  localparam word_idx_t WordChAdaptBaseline = 6'h27;

  // Global shadow registers, word index in RegionShadow
  localparam word_idx_t WordObsSettle = 6'h00;
  localparam word_idx_t WordObsCapLen = 6'h01;
  localparam word_idx_t WordObsFlatLen = 6'h02;
  localparam word_idx_t WordObsSatLimit = 6'h03;
  localparam word_idx_t WordObsDropLimit = 6'h04;
  localparam word_idx_t WordObsRatio = 6'h05;
  localparam word_idx_t WordObsDc = 6'h06;
  localparam word_idx_t WordPairCtrl = 6'h08;
  localparam word_idx_t WordAdaptLagRange = 6'h10;
  localparam word_idx_t WordAdaptConfThreshold = 6'h11;
  localparam word_idx_t WordAdaptPivotThreshold = 6'h12;
  localparam word_idx_t WordAdaptLambda = 6'h13;
  localparam word_idx_t WordAdaptNoisePower = 6'h14;
  localparam word_idx_t WordAdaptJob = 6'h15;
  localparam word_idx_t WordAdaptUnfreeze = 6'h16;
  localparam word_idx_t WordAdaptStatus = 6'h17;
  localparam word_idx_t WordAdaptCycles = 6'h18;
  localparam word_idx_t WordAlignLag = 6'h19;
  localparam word_idx_t WordAlignPhase = 6'h1a;
  localparam word_idx_t WordAlignConf = 6'h1b;
  localparam word_idx_t WordAlignGainRe = 6'h1c;
  localparam word_idx_t WordAlignGainIm = 6'h1d;
  localparam word_idx_t WordAdaptCoefSel = 6'h1e;
  localparam word_idx_t WordAdaptCoefRe = 6'h1f;
  localparam word_idx_t WordArbWindow = 6'h20;
  localparam word_idx_t WordArbBudget0 = 6'h21;
  localparam word_idx_t WordArbBudget3 = 6'h24;
  localparam word_idx_t WordArbWeight = 6'h25;
  localparam word_idx_t WordAdaptCoefIm = 6'h30;
  localparam word_idx_t WordAdaptJudgeScatter = 6'h31;

  // Interrupt sources
  localparam int unsigned IrqUnderflow = 0;
  localparam int unsigned IrqCapDone = MaxChains * CarriersPerChain;
  localparam int unsigned IrqCapFail = IrqCapDone + 1;
  localparam int unsigned IrqExpDone = IrqCapDone + 2;
  localparam int unsigned IrqExpError = IrqCapDone + 3;
  localparam int unsigned IrqImpDone = IrqCapDone + 4;
  localparam int unsigned IrqImpError = IrqCapDone + 5;
  localparam int unsigned IrqPaFault = IrqCapDone + 6;
  localparam int unsigned IrqJobDone = IrqPaFault + MaxChains;
  localparam int unsigned IrqJobReject = IrqJobDone + 1;
  localparam int unsigned IrqFreeze = IrqJobReject + 1;
  localparam int unsigned IrqSources = IrqFreeze + MaxChains;

  // Commit and import results
  typedef enum logic [2:0] {
    CommitAccepted     = 3'd0,
    CommitPending      = 3'd1,
    CommitPulseInvalid = 3'd2,
    CommitLutInvalid   = 3'd3,
    CommitModeChange   = 3'd4,
    CommitWideAdapt    = 3'd5
  } commit_result_e;

  // Why a mode change was refused, one bit each
  typedef struct packed {
    logic import_busy;
    logic trial;
    logic capture;
    logic job;
    logic enable;
  } mode_cause_t;

  typedef enum logic [2:0] {
    ImportAccepted  = 3'd0,
    ImportInFlight  = 3'd1,
    ImportSelected  = 3'd2,
    ImportBadTarget = 3'd3,
    ImportWide      = 3'd4
  } import_result_e;

  // Reset values
  localparam logic [GainW-1:0] UnityGain = 16'h4000;
  localparam logic [ArbWindowW-1:0] ArbWindowReset = 13'd4096;
  localparam logic [ArbBudgetW-1:0] ArbBudgetReset = 13'd4096;
  localparam logic [ArbWeightW-1:0] ArbWeightReset = 4'd1;
  localparam logic [31:0] JudgeScatterReset = 32'h3e4c_cccd;

  function automatic mtp_chain_cfg_t chain_reset();
    mtp_chain_cfg_t chain;
    chain = '0;
    for (int unsigned c = 0; c < CarriersPerChain; c++) chain.carrier[c].gain = UnityGain;
    chain.dpd.bypass = 1'b1;
    chain.out.gain   = UnityGain;
    for (int unsigned b = 0; b < 2; b++) chain.cfr.pulse_half[b] = PulseHalfW'(PulseCentre);
    return chain;
  endfunction

  function automatic mtp_cfg_t cfg_reset();
    mtp_cfg_t cfg;
    cfg = '0;
    for (int unsigned ch = 0; ch < MaxChains; ch++) cfg.chain[ch] = chain_reset();
    cfg.adapt.judge_scatter = JudgeScatterReset;
    cfg.arb.window = ArbWindowReset;
    for (int unsigned r = 0; r < CapRequesters; r++) begin
      cfg.arb.budget[r] = ArbBudgetReset;
      cfg.arb.weight[r] = ArbWeightReset;
    end
    return cfg;
  endfunction

  localparam mtp_cfg_t CfgReset = cfg_reset();

  // A marker is in flight for its launch clock and LatTotal + 8 more
  localparam int unsigned FlightClocks = LatTotal + 9;
  localparam int unsigned FlightW = $clog2(FlightClocks + 1);

  // Clocks from a marker to the unit that raises each event, where its counting follows
  // the new mode
  localparam int unsigned EventOffset[EventsPerChain] = '{
      0,
      0,
      LatDuc,
      LatDuc,
      LatDuc + LatCfrStage,
      LatDuc + 2 * LatCfrStage,
      LatDuc + 3 * LatCfrStage,
      LatDuc + LatCfr,
      LatDuc + LatCfr + LatHb,
      LatDuc + LatCfr + LatHb + LatDpd
  };

  // Pairs of a build, chains 2k and 2k + 1 both mapped
  function automatic int unsigned pair_count(int unsigned chains);
    return chains / 2;
  endfunction

  // The partner of a wide pair takes the lead's whole slice
  function automatic mtp_cfg_t follow_lead(mtp_cfg_t cfg, int unsigned chains);
    mtp_cfg_t view;
    view = cfg;
    for (int pair = 0; pair < int'(pair_count(chains)); pair++) begin
      if (cfg.chain[2*pair].wide) view.chain[2*pair+1] = cfg.chain[2*pair];
    end
    return view;
  endfunction

  // Byte-enable merge for a read-modify-write
  function automatic word_t merge_bytes(word_t old_value, word_t wdata,
                                        logic [ApbDataW/8-1:0] strb);
    word_t merged;
    for (int unsigned b = 0; b < ApbDataW / 8; b++) begin
      merged[8*b+:8] = strb[b] ? wdata[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  function automatic word_t carrier_read(mtp_carrier_cfg_t carrier, logic [1:0] select);
    word_t value;
    value = '0;
    case (select)
      2'd0: begin
        value[0]   = carrier.enable;
        value[5:4] = carrier.bw_class;
      end
      2'd1: value = carrier.nco_fcw;
      2'd2: value[15:0] = carrier.gain;
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic mtp_carrier_cfg_t carrier_write(mtp_carrier_cfg_t carrier, logic [1:0] select,
                                                     word_t data);
    case (select)
      2'd0: begin
        carrier.enable   = data[0];
        carrier.bw_class = data[5:4];
      end
      2'd1: carrier.nco_fcw = data;
      2'd2: carrier.gain = data[15:0];
      default: ;
    endcase
    return carrier;
  endfunction

  function automatic logic chain_word_mapped(word_idx_t word);
    case (word)
      WordChCtrl, WordChCar0Ctrl, WordChCar0Nco, WordChCar0Gain, WordChCar1Ctrl, WordChCar1Nco,
          WordChCar1Gain, WordChCfrCtrl, WordChCfrClip, WordChCfrStage0, WordChCfrStage1,
          WordChCfrStage2, WordChCfrPulse, WordChDpdCtrl, WordChDpdCross, WordChOutGain,
          WordChOutRamp,
          WordChOutCtrl, WordChOutAvgThreshold, WordChOutPeakThreshold, WordChAdaptCtrl,
          WordChAdaptInterval, WordChAdaptOrder:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // The wide bit has a register of its own
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t chain_read(mtp_chain_cfg_t chain, word_idx_t word);
    word_t value;
    value = '0;
    case (word)
      WordChCtrl: value[0] = chain.enable;
      WordChCar0Ctrl, WordChCar0Nco, WordChCar0Gain:
      value = carrier_read(chain.carrier[0], word[1:0]);
      WordChCar1Ctrl, WordChCar1Nco, WordChCar1Gain:
      value = carrier_read(chain.carrier[1], word[1:0]);
      WordChCfrCtrl: begin
        value[1:0] = chain.cfr.stages;
        value[4]   = chain.cfr.clip_enable;
        value[8]   = chain.cfr.pulse_bank;
      end
      WordChCfrClip: value[15:0] = chain.cfr.clip_threshold;
      WordChCfrStage0, WordChCfrStage1, WordChCfrStage2: begin
        value[15:0]  = chain.cfr.stage[word-WordChCfrStage0].threshold;
        value[18:16] = chain.cfr.stage[word-WordChCfrStage0].win_half;
      end
      WordChCfrPulse: begin
        value[PulseHalfW-1:0] = chain.cfr.pulse_half[0];
        value[8+:PulseHalfW]  = chain.cfr.pulse_half[1];
      end
      WordChDpdCtrl: begin
        value[0]    = chain.dpd.bypass;
        value[4]    = chain.dpd.lut_bank;
        value[15:8] = chain.dpd.branch_en;
      end
      WordChDpdCross: begin
        for (int unsigned m = 0; m < DpdMemBranches; m++) begin
          value[2*m+:2]   = chain.dpd.cross_d[m];
          value[8+2*m+:2] = chain.dpd.cross_e[m];
        end
      end
      WordChOutGain: value[15:0] = chain.out.gain;
      WordChOutRamp: value[15:0] = chain.out.ramp_step;
      WordChOutCtrl: begin
        value[0]   = chain.out.protect_enable;
        value[7:4] = chain.out.avg_window_log2;
      end
      WordChOutAvgThreshold: value = chain.out.avg_threshold;
      WordChOutPeakThreshold: value = chain.out.peak_threshold;
      WordChAdaptCtrl: begin
        value[0]    = chain.adapt.enable;
        value[15:8] = chain.adapt.mu;
      end
      WordChAdaptInterval: value[23:0] = chain.adapt.interval;
      WordChAdaptOrder: begin
        for (int unsigned b = 0; b < DpdBranches; b++) value[3*b+:3] = chain.adapt.order[b];
      end
      default: value = '0;
    endcase
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic mtp_chain_cfg_t chain_write(mtp_chain_cfg_t chain, word_idx_t word,
                                                 word_t data);
    case (word)
      WordChCtrl: chain.enable = data[0];
      WordChCar0Ctrl, WordChCar0Nco, WordChCar0Gain:
      chain.carrier[0] = carrier_write(chain.carrier[0], word[1:0], data);
      WordChCar1Ctrl, WordChCar1Nco, WordChCar1Gain:
      chain.carrier[1] = carrier_write(chain.carrier[1], word[1:0], data);
      WordChCfrCtrl: begin
        chain.cfr.stages      = data[1:0];
        chain.cfr.clip_enable = data[4];
        chain.cfr.pulse_bank  = data[8];
      end
      WordChCfrClip: chain.cfr.clip_threshold = data[15:0];
      WordChCfrStage0, WordChCfrStage1, WordChCfrStage2: begin
        chain.cfr.stage[word-WordChCfrStage0].threshold = data[15:0];
        chain.cfr.stage[word-WordChCfrStage0].win_half  = data[18:16];
      end
      WordChCfrPulse: begin
        chain.cfr.pulse_half[0] = data[PulseHalfW-1:0];
        chain.cfr.pulse_half[1] = data[8+:PulseHalfW];
      end
      WordChDpdCtrl: begin
        chain.dpd.bypass    = data[0];
        chain.dpd.lut_bank  = data[4];
        chain.dpd.branch_en = data[15:8];
      end
      WordChDpdCross: begin
        for (int unsigned m = 0; m < DpdMemBranches; m++) begin
          chain.dpd.cross_d[m] = data[2*m+:2];
          chain.dpd.cross_e[m] = data[8+2*m+:2];
        end
      end
      WordChOutGain: chain.out.gain = data[15:0];
      WordChOutRamp: chain.out.ramp_step = data[15:0];
      WordChOutCtrl: begin
        chain.out.protect_enable  = data[0];
        chain.out.avg_window_log2 = data[7:4];
      end
      WordChOutAvgThreshold: chain.out.avg_threshold = data;
      WordChOutPeakThreshold: chain.out.peak_threshold = data;
      WordChAdaptCtrl: begin
        chain.adapt.enable = data[0];
        chain.adapt.mu     = data[15:8];
      end
      WordChAdaptInterval: chain.adapt.interval = data[23:0];
      WordChAdaptOrder: begin
        for (int unsigned b = 0; b < DpdBranches; b++) chain.adapt.order[b] = data[3*b+:3];
      end
      default: ;
    endcase
    return chain;
  endfunction

  function automatic logic shared_word_mapped(word_idx_t word);
    case (word)
      WordObsSettle, WordObsCapLen, WordObsFlatLen, WordObsSatLimit, WordObsDropLimit,
          WordObsRatio, WordObsDc, WordAdaptLagRange, WordAdaptConfThreshold,
          WordAdaptPivotThreshold, WordAdaptLambda, WordAdaptNoisePower, WordAdaptJudgeScatter,
          WordArbWindow, WordArbWeight:
      return 1'b1;
      default: return (word >= WordArbBudget0) && (word <= WordArbBudget3);
    endcase
  endfunction

  // Observation, adaptation and arbiter groups
  typedef struct packed {
    mtp_obs_cfg_t   obs;
    mtp_adapt_cfg_t adapt;
    mtp_arb_cfg_t   arb;
  } shared_cfg_t;

  function automatic word_t shared_read(shared_cfg_t cfg, word_idx_t word);
    word_t value;
    value = '0;
    case (word)
      WordObsSettle: value[11:0] = cfg.obs.settle;
      WordObsCapLen: value[CapLenW-1:0] = cfg.obs.cap_len;
      WordObsFlatLen: value[15:0] = cfg.obs.flat_len;
      WordObsSatLimit: value[15:0] = cfg.obs.sat_limit;
      WordObsDropLimit: value[15:0] = cfg.obs.drop_limit;
      WordObsRatio: value = {cfg.obs.ratio_hi, cfg.obs.ratio_lo};
      WordObsDc: value[3:0] = cfg.obs.dc_shift;
      WordAdaptLagRange: value[9:0] = cfg.adapt.lag_range;
      WordAdaptConfThreshold: value[15:0] = cfg.adapt.conf_threshold;
      WordAdaptPivotThreshold: value = cfg.adapt.pivot_threshold;
      WordAdaptLambda: value = cfg.adapt.lambda;
      WordAdaptNoisePower: value = cfg.adapt.noise_power;
      WordAdaptJudgeScatter: value = cfg.adapt.judge_scatter;
      WordArbWindow: value[ArbWindowW-1:0] = cfg.arb.window;
      WordArbWeight: begin
        for (int unsigned r = 0; r < CapRequesters; r++) value[8*r+:ArbWeightW] = cfg.arb.weight[r];
      end
      default: begin
        if ((word >= WordArbBudget0) && (word <= WordArbBudget3)) begin
          value[ArbBudgetW-1:0] = cfg.arb.budget[word-WordArbBudget0];
        end
      end
    endcase
    return value;
  endfunction

  function automatic shared_cfg_t shared_write(shared_cfg_t cfg, word_idx_t word, word_t data);
    case (word)
      WordObsSettle: cfg.obs.settle = data[11:0];
      WordObsCapLen: cfg.obs.cap_len = data[CapLenW-1:0];
      WordObsFlatLen: cfg.obs.flat_len = data[15:0];
      WordObsSatLimit: cfg.obs.sat_limit = data[15:0];
      WordObsDropLimit: cfg.obs.drop_limit = data[15:0];
      WordObsRatio: begin
        cfg.obs.ratio_lo = data[15:0];
        cfg.obs.ratio_hi = data[31:16];
      end
      WordObsDc: cfg.obs.dc_shift = data[3:0];
      WordAdaptLagRange: cfg.adapt.lag_range = data[9:0];
      WordAdaptConfThreshold: cfg.adapt.conf_threshold = data[15:0];
      WordAdaptPivotThreshold: cfg.adapt.pivot_threshold = data;
      WordAdaptLambda: cfg.adapt.lambda = data;
      WordAdaptNoisePower: cfg.adapt.noise_power = data;
      WordAdaptJudgeScatter: cfg.adapt.judge_scatter = data;
      WordArbWindow: cfg.arb.window = data[ArbWindowW-1:0];
      WordArbWeight: begin
        for (int unsigned r = 0; r < CapRequesters; r++) cfg.arb.weight[r] = data[8*r+:ArbWeightW];
      end
      default: begin
        if ((word >= WordArbBudget0) && (word <= WordArbBudget3)) begin
          cfg.arb.budget[word-WordArbBudget0] = data[ArbBudgetW-1:0];
        end
      end
    endcase
    return cfg;
  endfunction

endpackage
