// Testbench top of mtp_adapt with a stream player and a delta sink
module tb_adapt_top
  import mtp_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  mtp_fp_t                                 noise_power,
    input  mtp_fp_t                                 pivot_threshold,
    input  mtp_fp_t                                 lambda,
    input  logic                                    nmse_valid,
    output logic                                    nmse_ready,
    input  logic    [$bits(mtp_align_result_t)-1:0] nmse_req_bits,
    output logic                                    nmse_done,
    output logic    [ $bits(mtp_nmse_result_t)-1:0] nmse_result_bits,
    input  logic                                    solve_valid,
    output logic                                    solve_ready,
    input  logic    [   $bits(mtp_solve_req_t)-1:0] solve_req_bits,
    output logic                                    solve_done,
    output logic    [$bits(mtp_solve_result_t)-1:0] solve_result_bits,
    input  logic                                    abort,
    output logic                                    busy,
    input  logic    [                         15:0] stream_length,
    input  logic    [                          6:0] play_gap,
    input  logic    [                          6:0] delta_gap,
    output logic    [                         31:0] cycle,
    output logic    [                         15:0] beats_taken,
    output logic    [                         15:0] stream_starts,
    output logic    [                         15:0] stream_dones,
    output logic    [                         31:0] last_beat_cycle,
    output logic    [                         31:0] stream_done_cycle,
    output logic    [                         15:0] delta_count,
    output logic    [                         15:0] delta_changes,
    output logic    [                         15:0] nmse_dones,
    output logic    [                         15:0] solve_dones,
    output logic    [$bits(mtp_solve_result_t)-1:0] last_solve_result,
    output logic    [                         31:0] last_solve_done_cycle,
    output logic    [ $bits(mtp_nmse_result_t)-1:0] last_nmse_result,
    output logic    [                         15:0] load_count
);

  localparam int unsigned StreamW = $bits(mtp_align_stream_t);
  localparam int unsigned DeltaW = $bits(mtp_delta_t);
  localparam int unsigned MaxBeats = 8192;
  localparam int unsigned MaxDeltas = 64;

  // Stream content written by the testbench, deltas read by it
  logic [StreamW-1:0] beats[MaxBeats];
  logic [DeltaW-1:0] deltas[MaxDeltas];

  mtp_align_result_t nmse_req;
  mtp_nmse_result_t nmse_result;
  mtp_solve_req_t solve_req;
  mtp_solve_result_t solve_result;
  logic stream_start;
  logic stream_valid;
  logic stream_ready;
  mtp_align_stream_t stream;
  logic stream_done;
  logic delta_valid;
  logic delta_ready;
  mtp_delta_t delta;

  assign nmse_req = nmse_req_bits;
  assign solve_req = solve_req_bits;
  assign nmse_result_bits = nmse_result;
  assign solve_result_bits = solve_result;

  mtp_adapt u_adapt (
      .clk            (clk),
      .rst_n          (rst_n),
      .noise_power    (noise_power),
      .pivot_threshold(pivot_threshold),
      .lambda         (lambda),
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
      .abort          (abort),
      .busy           (busy)
  );

  // Loads of A', U' and Y' into the solver, taken from inside the engine for a bit-exact check of the
  // Gram path. These names are internal, so a change of the solver's ports must be followed here.
  localparam int unsigned LoadW = 2 + 2 * CoefIdxW + $bits(mtp_cfp_t);
  localparam int unsigned MaxLoads = 512;
  logic [LoadW-1:0] loads[MaxLoads];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_count <= '0;
    end else if (solve_valid && solve_ready) begin
      load_count <= '0;
    end else if (u_adapt.u_solve.ld_valid) begin
      loads[load_count[8:0]] <= {
        u_adapt.u_solve.ld_kind,
        u_adapt.u_solve.ld_row,
        u_adapt.u_solve.ld_col,
        u_adapt.u_solve.ld_data
      };
      load_count <= load_count + 1;
    end
  end

  // Stream player with random bubbles, stopped by stream_done
  logic playing;
  logic [15:0] play_index;
  logic play_block;
  always_ff @(posedge clk) play_block <= ($urandom_range(99) < play_gap);
  assign stream_valid = playing && !play_block;
  assign stream = beats[play_index[12:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      playing <= 1'b0;
      play_index <= '0;
    end else begin
      if (stream_start) begin
        playing <= 1'b1;
        play_index <= '0;
      end else if (stream_done) begin
        playing <= 1'b0;
      end else if (stream_valid && stream_ready) begin
        play_index <= play_index + 1;
        if (play_index + 1 >= stream_length) playing <= 1'b0;
      end
    end
  end

  // Delta sink with random backpressure
  logic delta_block;
  always_ff @(posedge clk) delta_block <= ($urandom_range(99) < delta_gap);
  assign delta_ready = !delta_block;

  // Counters and checks
  logic held_delta_valid;
  mtp_delta_t held_delta;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
      beats_taken <= '0;
      stream_starts <= '0;
      stream_dones <= '0;
      last_beat_cycle <= '0;
      stream_done_cycle <= '0;
      delta_count <= '0;
      delta_changes <= '0;
      nmse_dones <= '0;
      solve_dones <= '0;
      last_solve_result <= '0;
      last_solve_done_cycle <= '0;
      last_nmse_result <= '0;
      held_delta_valid <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (stream_start) begin
        stream_starts <= stream_starts + 1;
        beats_taken   <= '0;
      end else if (stream_valid && stream_ready) begin
        beats_taken <= beats_taken + 1;
        if (stream.last) last_beat_cycle <= cycle;
      end
      if (stream_done) begin
        stream_dones <= stream_dones + 1;
        stream_done_cycle <= cycle;
      end
      if (delta_valid && delta_ready) begin
        deltas[delta_count[5:0]] <= delta;
        delta_count <= delta_count + 1;
      end
      if (held_delta_valid && (!delta_valid || delta != held_delta))
        delta_changes <= delta_changes + 1;
      held_delta_valid <= delta_valid && !delta_ready;
      held_delta <= delta;
      if (nmse_done) begin
        nmse_dones <= nmse_dones + 1;
        last_nmse_result <= nmse_result;
      end
      if (solve_done) begin
        solve_dones <= solve_dones + 1;
        last_solve_result <= solve_result;
        last_solve_done_cycle <= cycle;
      end
    end
  end

endmodule
