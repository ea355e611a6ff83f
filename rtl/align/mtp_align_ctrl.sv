// Job control of the alignment unit. A job runs as a sequence of passes over
// the capture: the coarse passes of the start and end windows, two fine
// passes, the final pass and then any number of aligned streams. For each pass
// we set up the reader ranges and the lane settings, feed one step per clock
// while both samples are there, and decide on the next pass from the lag
// power search, or from the fine score search after a fine pass. An abort
// drops the pass at once and drains before idle.
module mtp_align_ctrl
  import mtp_pkg::*;
  import mtp_align_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic              [        LagW-1:0] lag_range,
    input  logic              [       ConfW-1:0] conf_threshold,
    input  logic                                 job_valid,
    output logic                                 job_ready,
    input  mtp_job_t                             job,
    // The port name is fixed by the interface, and it is no C++ keyword.
    /* verilator lint_off SYMRSVDWORD */
    input  logic                                 abort,
    /* verilator lint_on SYMRSVDWORD */
    output logic                                 result_valid,
    output mtp_align_result_t                    result,
    input  logic                                 stream_start,
    input  logic                                 stream_done,
    output logic                                 busy,
    // Reader
    output logic                                 rd_start,
    output logic                                 rd_flush,
    output logic              [ RegionAddrW-1:0] rd_base,
    output logic              [      IndexW-1:0] rd_ref_first,
    output logic              [      IndexW-1:0] rd_ref_last,
    output logic              [      IndexW-1:0] rd_fb_first,
    output logic              [      IndexW-1:0] rd_fb_last,
    input  logic                                 ref_valid,
    input  mtp_iq_t                              ref_sample,
    output logic                                 ref_pop,
    input  logic                                 ref_done,
    input  logic                                 fb_valid,
    input  mtp_iq_t                              fb_sample,
    input  logic                                 fb_is_last,
    output logic                                 fb_pop,
    input  logic                                 rd_idle,
    // Steps
    output mtp_align_mode_e                      mode,
    output logic                                 pass_clear,
    output logic              [   CorrLanes-1:0] lane_active,
    output logic signed       [    FarrowTW-1:0] lane_t          [CorrLanes],
    output logic                                 step,
    output logic                                 step_ref,
    output logic                                 step_shift,
    output mtp_iq_t                              step_u,
    output mtp_align_fb_t                        step_fb,
    // Correlator lanes
    input  logic signed       [        AccW-1:0] acc_re          [CorrLanes],
    input  logic signed       [        AccW-1:0] acc_im          [CorrLanes],
    input  logic              [  TermCountW-1:0] count,
    input  logic                                 pass_done,
    // Lag power search
    output logic                                 power_clear,
    output logic                                 power_start,
    output logic signed       [        TagW-1:0] power_tag_base,
    output logic                                 power_tag_wide,
    output logic              [        LagW-1:0] power_range,
    input  logic                                 power_done,
    input  logic signed       [        TagW-1:0] power_best,
    output logic                                 power_finish,
    input  logic                                 power_conf_valid,
    input  logic              [       ConfW-1:0] power_conf,
    // Fine score search
    output logic                                 score_enable,
    input  logic                                 score_done,
    input  logic signed       [      PhaseW-1:0] score_best,
    // Aligned stream buffer
    input  logic                                 stream_out,
    input  logic              [StreamLevelW-1:0] stream_level,
    input  logic                                 stream_end,
    output logic                                 stream_flush
);

  localparam int unsigned WindowLast = AlignWindow - 1;
  localparam int unsigned StartFirst = 4;
  localparam int unsigned EndFirstFromEnd = AlignWindow + 4;
  localparam int unsigned EndCapFromEnd = 6;
  localparam int unsigned PassSpan = AlignWindow + CorrLanes - 2;
  localparam int unsigned FlushWait = 32;
  localparam int unsigned FlushW = $clog2(FlushWait + 1);
  localparam int unsigned InflightW = StreamLevelW + 1;
  localparam int unsigned HistoryBeats = 3;
  localparam int signed PhaseMin = -32;
  localparam int signed PhaseMax = 31;
  localparam int signed FineStep = 4;
  localparam int signed FineSpan = 8;
  localparam int unsigned CapLenMax = 2;

  typedef enum logic [3:0] {
    StIdle,
    StSetup,
    StSetup2,
    StStart,
    StRun,
    StPower,
    StConf,
    StHold,
    StFlush
  } state_e;

  typedef enum logic [2:0] {
    SearchStart,
    SearchEnd,
    SearchFine1,
    SearchFine2,
    SearchFinal,
    SearchStream
  } search_e;

  state_e state_q;
  search_e search_q;

  // Job and its sizes
  logic [ChainIdxW-1:0] chain_q;
  logic [CapSlotW-1:0] slot_q;
  logic unused_job;
  logic unused_best_sign;
  logic [ConfW-1:0] threshold_q;
  logic [LagW-1:0] range_q;
  logic [CapLenW-1:0] len_q;
  logic [LagW-1:0] range_in;
  logic [CapLenW-1:0] len_in;

  always_comb begin
    range_in = lag_range;
    if (lag_range == '0) begin
      range_in = LagW'(1);
    end else if (lag_range > LagW'(MaxLags)) begin
      range_in = LagW'(MaxLags);
    end
    len_in = (job.cap_len > CapLenW'(CapLenMax)) ? CapLenW'(CapLenMax) : job.cap_len;
  end

  // Per-job constants, kept as registers that follow their inputs
  logic [IndexW-1:0] length;
  logic [IndexW-1:0] n_minus_1_q;
  logic [IndexW-1:0] n_minus_2_q;
  logic [IndexW-1:0] n_minus_4_q;
  logic [IndexW-1:0] n_minus_5_q;
  logic [IndexW-1:0] end_first_q;
  logic [IndexW-1:0] end_short_cap_q;
  logic [IndexW-1:0] end_cap_q;
  logic [IndexW-1:0] start_cap_q;
  logic [RegionAddrW-1:0] base_q;

  // The capture length N wraps to zero in 13 bits for 8,192 samples, which
  // the subtractions below rely on.
  assign length = IndexW'((AlignWindow * 2) << len_q);

  always_ff @(posedge clk) begin
    n_minus_1_q <= length - IndexW'(1);
    n_minus_2_q <= length - IndexW'(2);
    n_minus_4_q <= length - IndexW'(4);
    n_minus_5_q <= length - IndexW'(5);
    end_first_q <= length - IndexW'(EndFirstFromEnd);
    end_short_cap_q <= length - IndexW'(EndCapFromEnd) + IndexW'(range_q);
    end_cap_q <= (range_q >= LagW'(EndCapFromEnd - 1)) ? n_minus_1_q : end_short_cap_q;
    start_cap_q <= IndexW'(range_q) + IndexW'(StartFirst + WindowLast - 1);
    base_q <= RegionAddrW'(slot_q) << (4'd8 + 4'(len_q));
  end

  // Search results
  logic [LagW-1:0] lag_q;
  logic [LagW-1:0] lag_end_q;
  logic [ConfW-1:0] conf_q;
  logic [ConfW-1:0] conf_end_q;
  logic signed [PhaseW-1:0] coarse_phase_q;
  logic signed [PhaseW-1:0] phase_q;
  mtp_cause_e cause_q;

  // Constants that follow the lag
  logic [IndexW-1:0] lag_plus_1_q;
  logic [IndexW-1:0] lag_plus_4_q;
  logic [IndexW-1:0] lag_plus_1027_q;
  logic [IndexW-1:0] ref_last_final_q;
  logic signed [PhaseW:0] fine_base_q;

  always_ff @(posedge clk) begin
    lag_plus_1_q <= IndexW'(lag_q) + IndexW'(1);
    lag_plus_4_q <= IndexW'(lag_q) + IndexW'(StartFirst);
    lag_plus_1027_q <= IndexW'(lag_q) + IndexW'(StartFirst + WindowLast);
    ref_last_final_q <= n_minus_2_q - IndexW'(lag_q);
    fine_base_q <= (PhaseW + 1)'(coarse_phase_q) - (PhaseW + 1)'(FineSpan);
  end

  // Jobs are taken from the second clock out of reset, so rst_n stays out of job_ready
  logic accept_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= 1'b1;
    end
  end

  // Coarse pass counters
  logic [LagW:0] lags_left_q;
  logic [IndexW-1:0] window_first_q;
  logic [IndexW-1:0] fb_first_q;
  logic [IndexW-1:0] ref_tail_q;
  logic [IndexW-1:0] fb_span_q;
  logic last_pass_q;
  logic first_pass_q;

  // Pass setup
  mtp_align_mode_e mode_q;
  logic [IndexW-1:0] ref_first_q;
  logic [IndexW-1:0] ref_last_q;
  logic [IndexW-1:0] fb_last_q;
  logic signed [PhaseW:0] fine_phase_q[CorrLanes];

  // Step engine
  logic [1:0] prefill_q;
  logic steps_done_q;
  logic [1:0] history_q;
  logic [InflightW-1:0] inflight_q;
  logic running;
  logic credit_ok;
  logic do_prefill;
  logic do_step;
  logic marked;

  // Flush
  logic [FlushW-1:0] flush_count_q;

  // Result
  logic result_given_q;
  logic result_load;
  logic result_aborted;
  mtp_cause_e result_cause;

  logic end_job;
  logic stream_stop;

  // Delay step, one lag of tolerance
  logic signed [LagW+1:0] lag_diff;
  logic lag_step;

  assign lag_diff = $signed((LagW + 2)'(power_best[LagW-1:0]) - (LagW + 2)'(lag_q));
  assign lag_step = (lag_diff > (LagW + 2)'(1)) || (lag_diff < -(LagW + 2)'(1));

  assign running = state_q == StRun;
  assign credit_ok = (mode_q != ModeStream) ||
      (InflightW'(stream_level) + inflight_q < InflightW'(StreamDepth));
  assign do_prefill = running && (prefill_q != '0) && ref_valid;
  assign do_step = running && (prefill_q == '0) && !steps_done_q && fb_valid
      && (ref_valid || ref_done) && credit_ok;
  assign ref_pop = do_prefill || (do_step && !ref_done);
  assign fb_pop = do_step;
  assign marked = |fb_sample.i[1:0];

  // A stream ends early on the engine's done pulse.
  assign stream_stop = stream_done && (search_q == SearchStream)
      && (state_q inside {StSetup, StSetup2, StStart, StRun});
  assign end_job = (abort && (state_q != StIdle) && (state_q != StFlush)) || stream_stop;

  // Steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= 1'b0;
      step_ref <= 1'b0;
      step_shift <= 1'b0;
    end else begin
      step <= do_step;
      step_ref <= do_step && !ref_done;
      step_shift <= ref_pop;
    end
  end

  always_ff @(posedge clk) begin
    step_u <= ref_sample;
    step_fb.y.i <= {fb_sample.i[SampleW-1:2], 2'b00};
    step_fb.y.q <= {fb_sample.q[SampleW-1:2], 2'b00};
    step_fb.term <= !marked && (history_q == '0);
    step_fb.last <= fb_is_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefill_q <= '0;
      steps_done_q <= 1'b0;
      history_q <= '0;
      inflight_q <= '0;
    end else begin
      if (state_q == StStart) begin
        prefill_q <= (mode_q == ModeCoarse) ? 2'd0 : 2'(FarrowPrefill);
        steps_done_q <= 1'b0;
        history_q <= (mode_q == ModeStream) ? 2'(HistoryBeats) : 2'd0;
      end else begin
        if (do_prefill) begin
          prefill_q <= prefill_q - 1'b1;
        end
        if (do_step && fb_is_last) begin
          steps_done_q <= 1'b1;
        end
        if (do_step && (history_q != '0)) begin
          history_q <= history_q - 1'b1;
        end
      end
      inflight_q <= inflight_q + InflightW'(do_step && (mode_q == ModeStream))
          - InflightW'(stream_out);
    end
  end

  // Lane settings of each pass
  always_ff @(posedge clk) begin
    for (int k = 0; k < CorrLanes; k++) begin
      if (state_q == StSetup2) begin
        fine_phase_q[k] <= (search_q == SearchFine1) ?
            (PhaseW + 1)'(PhaseMin + FineStep * k) : fine_base_q + (PhaseW + 1)'(k);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_active <= '0;
      for (int k = 0; k < CorrLanes; k++) begin
        lane_t[k] <= '0;
      end
    end else if (state_q == StStart) begin
      for (int k = 0; k < CorrLanes; k++) begin
        case (mode_q)
          ModeCoarse: begin
            lane_active[k] <= lags_left_q > (LagW + 1)'(k);
            lane_t[k] <= '0;
          end
          ModeFine: begin
            lane_active[k] <= (fine_phase_q[k] >= (PhaseW + 1)'(PhaseMin))
                && (fine_phase_q[k] <= (PhaseW + 1)'(PhaseMax));
            lane_t[k] <= FarrowTW'(-fine_phase_q[k]);
          end
          default: begin
            lane_active[k] <= 1'b0;
            lane_t[k] <= -phase_q;
          end
        endcase
      end
    end
  end

  // Pass ranges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= ModeNone;
      ref_first_q <= '0;
      ref_last_q <= '0;
      fb_span_q <= '0;
      fb_last_q <= '0;
    end else if (state_q == StSetup) begin
      case (search_q)
        SearchStart, SearchEnd: begin
          mode_q <= ModeCoarse;
          ref_first_q <= window_first_q;
          if (search_q == SearchStart) begin
            ref_last_q <= IndexW'(StartFirst + WindowLast);
          end else begin
            ref_last_q <= (ref_tail_q < n_minus_5_q) ? ref_tail_q : n_minus_5_q;
          end
          fb_span_q <= fb_first_q + IndexW'(PassSpan);
        end
        SearchFine1, SearchFine2: begin
          mode_q <= ModeFine;
          ref_first_q <= IndexW'(StartFirst - 1);
          ref_last_q <= IndexW'(StartFirst + WindowLast + 2);
          fb_span_q <= lag_plus_1027_q;
        end
        SearchFinal: begin
          mode_q <= ModeFinal;
          ref_first_q <= IndexW'(StartFirst - 1);
          ref_last_q <= ref_last_final_q;
          fb_span_q <= n_minus_4_q;
        end
        default: begin
          mode_q <= ModeStream;
          ref_first_q <= '0;
          ref_last_q <= ref_last_final_q;
          fb_span_q <= n_minus_4_q;
        end
      endcase
    end else if (state_q == StSetup2) begin
      if (mode_q == ModeCoarse) begin
        if (search_q == SearchStart) begin
          fb_last_q <= (fb_span_q < start_cap_q) ? fb_span_q : start_cap_q;
        end else begin
          // The end window always runs into the end of the capture.
          fb_last_q <= end_cap_q;
        end
      end else begin
        fb_last_q <= fb_span_q;
      end
    end else if (state_q == StHold || state_q == StIdle) begin
      mode_q <= ModeNone;
    end
  end

  always_comb begin
    case (search_q)
      SearchStart, SearchEnd: rd_fb_first = fb_first_q;
      SearchStream: rd_fb_first = lag_plus_1_q;
      default: rd_fb_first = lag_plus_4_q;
    endcase
  end

  assign rd_base = base_q;
  assign rd_ref_first = ref_first_q;
  assign rd_ref_last = ref_last_q;
  assign rd_fb_last = fb_last_q;
  // The reader is flushed in the cycle of an abort already, because a read it
  // raised in that cycle would reach the memory after the job has ended.
  assign rd_start = (state_q == StStart) && !end_job;
  assign rd_flush = (state_q == StFlush) || end_job;
  assign pass_clear = state_q == StStart;
  assign mode = mode_q;
  assign stream_flush = state_q == StFlush;

  // Power search settings
  logic signed [TagW-1:0] coarse_tag_q;

  always_comb begin
    power_tag_wide = search_q == SearchFine1;
    case (search_q)
      SearchFine1: power_tag_base = TagW'(PhaseMin);
      SearchFine2: power_tag_base = TagW'(fine_base_q);
      default: power_tag_base = coarse_tag_q;
    endcase
  end

  assign power_range = range_q;
  assign power_clear = (state_q == StStart) && first_pass_q;

  // Fine searches end on the score search
  logic fine_search;
  logic search_done;

  assign fine_search  = search_q inside {SearchFine1, SearchFine2};
  assign score_enable = (state_q == StPower) && fine_search;
  assign search_done  = fine_search ? score_done : power_done;

  // Main sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      search_q <= SearchStart;
      chain_q <= '0;
      slot_q <= '0;
      threshold_q <= '0;
      range_q <= LagW'(1);
      len_q <= '0;
      lags_left_q <= '0;
      window_first_q <= '0;
      fb_first_q <= '0;
      ref_tail_q <= '0;
      coarse_tag_q <= '0;
      last_pass_q <= 1'b0;
      first_pass_q <= 1'b0;
      lag_end_q <= '0;
      conf_q <= '0;
      conf_end_q <= '0;
      coarse_phase_q <= '0;
      phase_q <= '0;
      cause_q <= CauseNone;
      busy <= 1'b0;
      power_start <= 1'b0;
      power_finish <= 1'b0;
      flush_count_q <= '0;
      result_given_q <= 1'b0;
    end else begin
      power_start  <= 1'b0;
      power_finish <= 1'b0;
      if (result_load) begin
        result_given_q <= 1'b1;
      end

      if (end_job) begin
        busy <= 1'b0;
        flush_count_q <= FlushW'(FlushWait);
        state_q <= StFlush;
      end else begin
        case (state_q)
          StIdle: begin
            if (job_valid && job_ready) begin
              chain_q <= job.chain;
              slot_q <= job.slot;
              threshold_q <= conf_threshold;
              range_q <= range_in;
              len_q <= len_in;
              busy <= 1'b1;
              result_given_q <= 1'b0;
              search_q <= SearchStart;
              lags_left_q <= (LagW + 1)'(range_in);
              window_first_q <= IndexW'(StartFirst);
              fb_first_q <= IndexW'(StartFirst);
              coarse_tag_q <= '0;
              first_pass_q <= 1'b1;
              lag_end_q <= '0;
              conf_q <= '0;
              conf_end_q <= '0;
              coarse_phase_q <= '0;
              phase_q <= '0;
              cause_q <= CauseNone;
              state_q <= StSetup;
            end
          end

          StSetup: begin
            last_pass_q <= (lags_left_q <= (LagW + 1)'(CorrLanes));
            state_q <= StSetup2;
          end

          StSetup2: state_q <= StStart;

          StStart: state_q <= StRun;

          StRun: begin
            if (mode_q == ModeStream) begin
              if (stream_end) begin
                state_q <= StHold;
              end
            end else if (pass_done) begin
              if (mode_q == ModeFinal) begin
                cause_q <= CauseNone;
                state_q <= StHold;
              end else begin
                power_start <= 1'b1;
                state_q <= StPower;
              end
            end
          end

          StPower: begin
            if (search_done) begin
              first_pass_q <= 1'b0;
              case (search_q)
                SearchStart, SearchEnd: begin
                  if (last_pass_q) begin
                    power_finish <= 1'b1;
                    state_q <= StConf;
                  end else begin
                    lags_left_q <= lags_left_q - (LagW + 1)'(CorrLanes);
                    fb_first_q <= fb_first_q + IndexW'(CorrLanes);
                    ref_tail_q <= ref_tail_q - IndexW'(CorrLanes);
                    coarse_tag_q <= coarse_tag_q + TagW'(CorrLanes);
                    state_q <= StSetup;
                  end
                end
                SearchFine1: begin
                  coarse_phase_q <= score_best;
                  search_q <= SearchFine2;
                  first_pass_q <= 1'b1;
                  state_q <= StSetup;
                end
                default: begin
                  phase_q  <= score_best;
                  search_q <= SearchFinal;
                  state_q  <= StSetup;
                end
              endcase
            end
          end

          StConf: begin
            if (power_conf_valid) begin
              first_pass_q <= 1'b1;
              if (search_q == SearchStart) begin
                conf_q <= power_conf;
                if (power_conf < threshold_q) begin
                  cause_q <= CauseConfidence;
                  busy <= 1'b0;
                  flush_count_q <= FlushW'(FlushWait);
                  state_q <= StFlush;
                end else begin
                  search_q <= SearchEnd;
                  lags_left_q <= (LagW + 1)'(range_q);
                  window_first_q <= end_first_q;
                  fb_first_q <= end_first_q;
                  ref_tail_q <= n_minus_1_q;
                  coarse_tag_q <= '0;
                  state_q <= StSetup;
                end
              end else begin
                lag_end_q  <= LagW'(power_best);
                conf_end_q <= power_conf;
                if (power_conf < threshold_q) begin
                  cause_q <= CauseConfidence;
                  busy <= 1'b0;
                  flush_count_q <= FlushW'(FlushWait);
                  state_q <= StFlush;
                end else if (lag_step) begin
                  cause_q <= CauseDelayStep;
                  busy <= 1'b0;
                  flush_count_q <= FlushW'(FlushWait);
                  state_q <= StFlush;
                end else begin
                  search_q <= SearchFine1;
                  state_q  <= StSetup;
                end
              end
            end
          end

          StHold: begin
            if (stream_done) begin
              busy <= 1'b0;
              state_q <= StIdle;
            end else if (stream_start && (cause_q == CauseNone)) begin
              search_q <= SearchStream;
              state_q  <= StSetup;
            end
          end

          StFlush: begin
            if (flush_count_q != '0) begin
              flush_count_q <= flush_count_q - 1'b1;
            end else if (rd_idle && (stream_level == '0)) begin
              state_q <= StIdle;
            end
          end

          default: state_q <= StIdle;
        endcase
      end
    end
  end

  // Start lag, a data register loaded before every use
  always_ff @(posedge clk) begin
    if (!end_job && state_q == StConf && power_conf_valid && search_q == SearchStart) begin
      lag_q <= LagW'(power_best);
    end
  end

  // Result, once per job
  always_comb begin
    result_load = 1'b0;
    result_aborted = 1'b0;
    result_cause = CauseNone;
    if (end_job) begin
      result_load = !result_given_q && !stream_stop;
      result_aborted = 1'b1;
    end else if (state_q == StRun && mode_q == ModeFinal && pass_done) begin
      result_load = 1'b1;
    end else if (state_q == StConf && power_conf_valid) begin
      if (power_conf < threshold_q) begin
        result_load  = 1'b1;
        result_cause = CauseConfidence;
      end else if (search_q == SearchEnd && lag_step) begin
        result_load  = 1'b1;
        result_cause = CauseDelayStep;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result <= '0;
    end else begin
      result_valid <= result_load;
      if (result_load) begin
        result <= '0;
        result.chain <= chain_q;
        result.slot <= slot_q;
        result.aborted <= result_aborted;
        if (!result_aborted) begin
          result.cause <= result_cause;
          result.lag   <= (search_q == SearchStart) ? LagW'(power_best) : lag_q;
          result.conf  <= (search_q == SearchStart) ? power_conf : conf_q;
          if (search_q == SearchEnd) begin
            result.lag_end  <= LagW'(power_best);
            result.conf_end <= power_conf;
          end else if (search_q == SearchFinal) begin
            result.lag_end  <= lag_end_q;
            result.conf_end <= conf_end_q;
            result.phase    <= phase_q;
            result.syu_re   <= acc_re[0];
            result.syu_im   <= acc_im[0];
            result.suu      <= acc_re[1];
            result.syy      <= acc_re[2];
            result.count    <= count;
          end
        end
      end
    end
  end

  assign job_ready = accept_q && (state_q == StIdle);

  // The flags of the job are for the job controller, and a tag wider than a
  // lag keeps the sign of the fine phases.
  assign unused_job = job.software ^ job.cap_fail;
  assign unused_best_sign = power_best[TagW-1];

`ifndef SYNTHESIS
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) result_load |-> !result_given_q);

  a_stream_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_start && state_q == StHold |-> cause_q == CauseNone);

  a_no_step_out_of_run :
  assert property (@(posedge clk) disable iff (!rst_n) (ref_pop || fb_pop) |-> running);

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      InflightW'(stream_level) + inflight_q <= InflightW'(StreamDepth));
`endif

endmodule
