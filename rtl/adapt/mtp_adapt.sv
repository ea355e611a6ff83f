// Adaptation engine with its two tasks. The NMSE task runs in its own block.
// The solve task sets up the basis and Gram tables for the chain's layout,
// starts one aligned stream and takes a beat only every ceil(entries / 16)
// clocks, so neither the phi units nor the Gram lanes are ever overrun. Once
// the stream has drained, the accumulators are normalized into the solver,
// whose step and result go straight to the outputs.
module mtp_adapt
  import mtp_pkg::*;
#(
    parameter type nmse_req_t = mtp_align_result_t,
    parameter type nmse_rsp_t = mtp_nmse_result_t,
    parameter type solve_req_t = mtp_solve_req_t,
    parameter type solve_rsp_t = mtp_solve_result_t,
    parameter type stream_t = mtp_align_stream_t,
    parameter type delta_t = mtp_delta_t
) (
    input  logic       clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  mtp_fp_t    noise_power,
    input  mtp_fp_t    pivot_threshold,
    input  mtp_fp_t    lambda,
    // NMSE task
    input  logic       nmse_valid,
    output logic       nmse_ready,
    input  nmse_req_t  nmse_req,
    output logic       nmse_done,
    output nmse_rsp_t  nmse_result,
    // Solve task
    input  logic       solve_valid,
    output logic       solve_ready,
    input  solve_req_t solve_req,
    output logic       stream_start,
    input  logic       stream_valid,
    output logic       stream_ready,
    input  stream_t    stream,
    output logic       stream_done,
    output logic       delta_valid,
    input  logic       delta_ready,
    output delta_t     delta,
    output logic       solve_done,
    output solve_rsp_t solve_result,
    // The port name is fixed by the engine's interface, so the C++ word warning is waived.
    /* verilator lint_off SYMRSVDWORD */
    input  logic       abort,
    /* verilator lint_on SYMRSVDWORD */
    output logic       busy
);

  localparam int unsigned GramEntries = MaxCoefs * (MaxCoefs + 1) / 2 + 2 * MaxCoefs;
  localparam int unsigned GramSlots = (GramEntries + GramLanes - 1) / GramLanes;
  localparam int unsigned GramSlotW = $clog2(GramSlots + 1);
  localparam int unsigned GramLaneW = $clog2(GramLanes);
  localparam int unsigned GramEntryW = $clog2(GramEntries + 1);
  localparam int unsigned GramSrcW = $clog2(MaxCoefs + 2);
  localparam int unsigned ExponentW = $clog2(AccW);
  localparam int unsigned SizeW = CoefIdxW + 1;
  localparam int unsigned OrderSumW = SizeW;

  typedef enum logic [2:0] {
    Idle,
    Setup,
    Stream,
    Drain,
    Normalize,
    Solve,
    Finish
  } state_e;

  // Out of reset
  // The ready outputs are gated by a flop that rises one clock after reset,
  // so they are low while rst_n is asserted.
  logic alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // NMSE task
  logic nmse_req_ready;
  logic nmse_busy_q;

  mtp_adapt_nmse u_nmse (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (nmse_valid && alive_q),
      .req_ready  (nmse_req_ready),
      .req        (nmse_req),
      .noise_power(noise_power),
      .abort      (abort),
      .done       (nmse_done),
      .result     (nmse_result)
  );

  assign nmse_ready = nmse_req_ready && alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nmse_busy_q <= 1'b0;
    end else if (nmse_valid && nmse_ready) begin
      nmse_busy_q <= 1'b1;
    end else if (nmse_done) begin
      nmse_busy_q <= 1'b0;
    end
  end

  // Solve request
  state_e state_q;
  mtp_basis_cfg_t basis_q;
  mtp_cfp_t gain_q;
  mtp_fp_t pivot_q;
  mtp_fp_t lambda_q;
  logic [SizeW-1:0] size_q;
  logic [OrderSumW-1:0] order_sum;
  logic size_bad_q;
  logic solve_take;
  logic solver_busy;

  always_comb begin
    order_sum = '0;
    for (int b = 0; b < DpdBranches; b++) begin
      order_sum = order_sum + OrderSumW'(solve_req.basis.order[b]);
    end
  end

  assign solve_ready = alive_q && state_q == Idle && !solver_busy;
  assign solve_take  = solve_valid && solve_ready;

  always_ff @(posedge clk) begin
    if (solve_take) begin
      basis_q  <= solve_req.basis;
      gain_q   <= solve_req.gain;
      pivot_q  <= pivot_threshold;
      lambda_q <= lambda;
      size_q   <= order_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_bad_q <= 1'b0;
    end else if (solve_take) begin
      size_bad_q <= order_sum == '0 || order_sum > OrderSumW'(MaxCoefs);
    end
  end

  // Units
  logic setup_q;
  logic flush;
  logic basis_setup_done;
  logic gram_setup_done;
  logic [GramSlotW-1:0] beat_clocks;
  logic [GramEntryW-1:0] entries;
  logic beat_take;
  logic phi_valid;
  mtp_iq_t phi[MaxCoefs];
  mtp_iq_t phi_u;
  mtp_iq_t phi_y;
  logic phi_term;
  logic phi_last;
  logic gram_done;
  logic rd_valid;
  logic [GramLaneW-1:0] rd_lane;
  logic [GramSlotW-1:0] rd_slot;
  logic signed [AccW-1:0] rd_re;
  logic signed [AccW-1:0] rd_im;
  logic [GramSrcW-1:0] rd_row;
  logic [GramSrcW-1:0] rd_col;
  logic norm_start;
  logic norm_busy;
  logic norm_done;
  // The shared exponent is kept for observation in simulation only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ExponentW-1:0] exponent;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ld_valid;
  logic [1:0] ld_kind;
  logic [CoefIdxW-1:0] ld_row;
  logic [CoefIdxW-1:0] ld_col;
  mtp_cfp_t ld_data;
  logic solver_start;
  logic solver_abort;
  logic solver_done;
  solve_rsp_t solver_result;

  mtp_adapt_basis u_basis (
      .clk       (clk),
      .rst_n     (rst_n),
      .setup     (setup_q),
      .basis     (basis_q),
      .setup_done(basis_setup_done),
      .flush     (flush),
      .in_valid  (beat_take),
      .in_beat   (stream),
      .out_valid (phi_valid),
      .out_phi   (phi),
      .out_u     (phi_u),
      .out_y     (phi_y),
      .out_term  (phi_term),
      .out_last  (phi_last)
  );

  mtp_adapt_gram u_gram (
      .clk        (clk),
      .rst_n      (rst_n),
      .setup      (setup_q),
      .size       (size_q),
      .setup_done (gram_setup_done),
      .beat_clocks(beat_clocks),
      .entries    (entries),
      .flush      (flush),
      .in_valid   (phi_valid),
      .in_phi     (phi),
      .in_u       (phi_u),
      .in_y       (phi_y),
      .in_term    (phi_term),
      .in_last    (phi_last),
      .done       (gram_done),
      .rd_valid   (rd_valid),
      .rd_lane    (rd_lane),
      .rd_slot    (rd_slot),
      .rd_re      (rd_re),
      .rd_im      (rd_im),
      .rd_row     (rd_row),
      .rd_col     (rd_col)
  );

  mtp_adapt_norm u_norm (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (norm_start),
      .entries (entries),
      .flush   (flush),
      .busy    (norm_busy),
      .exponent(exponent),
      .rd_valid(rd_valid),
      .rd_lane (rd_lane),
      .rd_slot (rd_slot),
      .rd_re   (rd_re),
      .rd_im   (rd_im),
      .rd_row  (rd_row),
      .rd_col  (rd_col),
      .ld_valid(ld_valid),
      .ld_kind (ld_kind),
      .ld_row  (ld_row),
      .ld_col  (ld_col),
      .ld_data (ld_data),
      .done    (norm_done)
  );

  mtp_adapt_solve u_solve (
      .clk            (clk),
      .rst_n          (rst_n),
      .ld_valid       (ld_valid),
      .ld_kind        (ld_kind),
      .ld_row         (ld_row),
      .ld_col         (ld_col),
      .ld_data        (ld_data),
      .start          (solver_start),
      .size           (size_q),
      .pivot_threshold(pivot_q),
      .lambda         (lambda_q),
      .gain           (gain_q),
      .abort          (solver_abort),
      .delta_valid    (delta_valid),
      .delta_ready    (delta_ready),
      .delta          (delta),
      .done           (solver_done),
      .result         (solver_result),
      .busy           (solver_busy)
  );

  // Solve task
  logic [GramSlotW-1:0] cooldown_q;
  logic stream_open_q;
  logic stream_done_q;
  logic stream_start_q;
  logic solve_done_q;
  solve_rsp_t solve_result_q;
  logic own_abort;

  assign own_abort = abort && state_q != Idle && state_q != Solve && state_q != Finish;
  assign flush = own_abort;
  assign stream_ready = state_q == Stream && stream_open_q && cooldown_q == '0;
  assign beat_take = stream_valid && stream_ready && !abort;
  assign norm_start = state_q == Drain && gram_done && !abort;
  assign solver_start = state_q == Normalize && norm_done && !abort;
  assign solver_abort = abort && state_q == Solve;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= Idle;
      setup_q <= 1'b0;
      cooldown_q <= '0;
      stream_open_q <= 1'b0;
      stream_done_q <= 1'b0;
      stream_start_q <= 1'b0;
      solve_done_q <= 1'b0;
      solve_result_q <= '0;
    end else begin
      setup_q <= 1'b0;
      stream_done_q <= 1'b0;
      stream_start_q <= 1'b0;
      solve_done_q <= 1'b0;

      if (cooldown_q != '0) begin
        cooldown_q <= cooldown_q - 1'b1;
      end

      if (own_abort) begin
        state_q <= Idle;
        solve_done_q <= 1'b1;
        solve_result_q <= '{aborted: 1'b1, cause: CauseNone};
        stream_open_q <= 1'b0;
        cooldown_q <= '0;
        if (state_q == Setup || state_q == Stream) begin
          stream_done_q <= 1'b1;
        end
      end else begin
        case (state_q)
          Idle: begin
            if (solve_take) begin
              state_q <= Setup;
              setup_q <= order_sum != '0 && order_sum <= OrderSumW'(MaxCoefs);
            end
          end

          Setup: begin
            if (size_bad_q) begin
              // A layout outside 1 .. 24 coefficients is refused before the
              // stream, and the capture is released at once.
              state_q <= Finish;
              stream_done_q <= 1'b1;
              solve_result_q <= '{aborted: 1'b0, cause: CausePivot};
            end else if (!setup_q && basis_setup_done && gram_setup_done) begin
              state_q <= Stream;
              stream_start_q <= 1'b1;
              stream_open_q <= 1'b1;
              cooldown_q <= '0;
            end
          end

          Stream: begin
            if (beat_take) begin
              cooldown_q <= beat_clocks - 1'b1;
              if (stream.last) begin
                state_q <= Drain;
                stream_open_q <= 1'b0;
                stream_done_q <= 1'b1;
              end
            end
          end

          Drain: begin
            if (gram_done) begin
              state_q <= Normalize;
            end
          end

          Normalize: begin
            if (norm_done) begin
              state_q <= Solve;
            end
          end

          Solve: begin
            if (solver_done) begin
              state_q <= Idle;
              solve_done_q <= 1'b1;
              solve_result_q <= solver_result;
            end
          end

          Finish: begin
            state_q <= Idle;
            solve_done_q <= 1'b1;
          end

          default: begin
            state_q <= Idle;
          end
        endcase
      end
    end
  end

  assign stream_start = stream_start_q;
  assign stream_done  = stream_done_q;
  assign solve_done   = solve_done_q;
  assign solve_result = solve_result_q;
  assign busy         = nmse_busy_q || state_q != Idle || solver_busy;

`ifndef SYNTHESIS
  a_solve_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      solve_valid && !solve_ready |=> !solve_valid || $stable(
      solve_req
  ));

  a_no_ready_in_task :
  assert property (@(posedge clk) disable iff (!rst_n) state_q != Idle |-> !solve_ready);

  a_stream_only_streaming :
  assert property (@(posedge clk) disable iff (!rst_n) stream_ready |-> state_q == Stream);

  a_delta_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      delta_valid && !delta_ready && !abort |=> delta_valid && $stable(
      delta
  ));

  a_delta_only_solving :
  assert property (@(posedge clk) disable iff (!rst_n) delta_valid |-> state_q == Solve);

  a_one_done_per_task :
  assert property (@(posedge clk) disable iff (!rst_n) solve_done |-> state_q == Idle);

  a_norm_follows_gram :
  assert property (@(posedge clk) disable iff (!rst_n)
      norm_busy |-> state_q == Normalize || state_q == Idle);

  a_solver_loaded_quietly :
  assert property (@(posedge clk) disable iff (!rst_n) ld_valid |-> !solver_busy);

  a_nmse_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) nmse_done |-> nmse_busy_q);
`endif

endmodule
