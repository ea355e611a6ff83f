// Alignment unit and adaptation engine as the coefficient manager sees them, free within the
// handshake rules of their specifications
module mtp_fv_coef_units
  import mtp_pkg::*;
#(
    parameter int unsigned AlignIdleClocks = 6,
    parameter int unsigned EngineAbortClocks = 4
) (
    input logic clk,
    input logic rst_n,

    // Free choices
    input logic              align_answer,
    input mtp_align_result_t align_answer_result,
    input logic              align_idle_early,
    input logic              engine_answer,
    input mtp_nmse_result_t  nmse_answer,
    input mtp_solve_result_t solve_answer,
    input logic              stream_done_early,

    // Manager side
    input  logic              align_job_valid,
    output logic              align_job_ready,
    input  logic              align_abort,
    output logic              align_result_valid,
    output mtp_align_result_t align_result,
    input  logic              nmse_valid,
    output logic              nmse_ready,
    output logic              nmse_done,
    output mtp_nmse_result_t  nmse_result,
    input  logic              solve_valid,
    output logic              solve_ready,
    output logic              solve_done,
    output mtp_solve_result_t solve_result,
    input  logic              adapt_abort,
    output logic              solve_running
);

  localparam int unsigned AlignCountW = $clog2(AlignIdleClocks + 1);
  localparam int unsigned EngineCountW = $clog2(EngineAbortClocks + 1);

  // Alignment unit. It is ready exactly while idle, gives one result per job (an aborted one
  // in the clock after an abort that came before any result), goes idle at once after a
  // rejected result, holds a passing job until stream_done or an abort, and is idle again
  // within AlignIdleClocks of that abort or release.
  typedef enum logic [1:0] {
    AlignIdle,
    AlignWork,
    AlignHold,
    AlignDrain
  } align_state_e;

  align_state_e align_state_q = AlignIdle;
  logic align_abort_late_q = 1'b0;
  logic [AlignCountW-1:0] align_count_q = '0;
  logic stream_done;
  logic align_release;

  assign align_job_ready = rst_n && align_state_q == AlignIdle;
  assign align_result_valid = align_state_q == AlignWork && (align_answer || align_abort_late_q);

  always_comb begin
    align_result = align_answer_result;
    if (align_abort_late_q || align_answer_result.aborted) begin
      align_result.aborted = 1'b1;
      align_result.cause = CauseNone;
    end
  end

  assign align_release = align_state_q == AlignHold && (align_abort || stream_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      align_state_q <= AlignIdle;
      align_abort_late_q <= 1'b0;
      align_count_q <= '0;
    end else begin
      align_abort_late_q <= 1'b0;
      case (align_state_q)
        AlignIdle: begin
          if (align_job_valid) begin
            align_state_q <= AlignWork;
          end
        end
        AlignWork: begin
          if (align_result_valid) begin
            if (align_result.aborted || align_abort) begin
              align_state_q <= AlignDrain;
              align_count_q <= AlignCountW'(align_abort_late_q ? 2 : 1);
            end else if (align_result.cause != CauseNone) begin
              align_state_q <= AlignIdle;
            end else begin
              align_state_q <= AlignHold;
            end
          end else if (align_abort) begin
            align_abort_late_q <= 1'b1;
          end
        end
        AlignHold: begin
          if (align_release) begin
            align_state_q <= AlignDrain;
            align_count_q <= AlignCountW'(1);
          end
        end
        default: begin
          align_count_q <= align_count_q + 1'b1;
          if (align_idle_early || align_count_q == AlignCountW'(AlignIdleClocks - 1)) begin
            align_state_q <= AlignIdle;
          end
        end
      endcase
    end
  end

  // Engine. It is ready exactly while idle, runs one task at a time, gives one done pulse per
  // task (with aborted set, within EngineAbortClocks of an abort), and raises stream_done once
  // per solve task, no later than its done pulse.
  typedef enum logic [1:0] {
    EngineIdle,
    EngineNmse,
    EngineSolve
  } engine_state_e;

  engine_state_e engine_state_q = EngineIdle;
  logic engine_aborted_q = 1'b0;
  logic [EngineCountW-1:0] engine_count_q = '0;
  logic stream_done_sent_q = 1'b0;
  logic engine_end;
  logic engine_forced;

  assign nmse_ready = rst_n && engine_state_q == EngineIdle;
  assign solve_ready = rst_n && engine_state_q == EngineIdle;
  assign engine_forced = engine_aborted_q && engine_count_q == EngineCountW'(EngineAbortClocks - 1);
  assign engine_end = engine_answer || engine_forced;
  assign nmse_done = engine_state_q == EngineNmse && engine_end;
  assign solve_done = engine_state_q == EngineSolve && engine_end;
  assign solve_running = engine_state_q == EngineSolve && !engine_aborted_q;
  assign stream_done = engine_state_q == EngineSolve && !stream_done_sent_q
      && (stream_done_early || engine_end);

  always_comb begin
    nmse_result = nmse_answer;
    solve_result = solve_answer;
    if (engine_aborted_q) begin
      nmse_result.aborted  = 1'b1;
      solve_result.aborted = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_state_q <= EngineIdle;
      engine_aborted_q <= 1'b0;
      engine_count_q <= '0;
      stream_done_sent_q <= 1'b0;
    end else begin
      if (engine_aborted_q) begin
        engine_count_q <= engine_count_q + 1'b1;
      end
      if (stream_done) begin
        stream_done_sent_q <= 1'b1;
      end
      case (engine_state_q)
        EngineIdle: begin
          engine_aborted_q <= 1'b0;
          engine_count_q <= '0;
          stream_done_sent_q <= 1'b0;
          if (nmse_valid) begin
            engine_state_q <= EngineNmse;
          end else if (solve_valid) begin
            engine_state_q <= EngineSolve;
          end
        end
        default: begin
          if (engine_end) begin
            engine_state_q <= EngineIdle;
          end else if (adapt_abort && !engine_aborted_q) begin
            engine_aborted_q <= 1'b1;
          end
        end
      endcase
    end
  end
endmodule
