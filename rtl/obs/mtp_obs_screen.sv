// Saturation and drop counts and flatline detection over the raw feedback of a capture
module mtp_obs_screen
  import mtp_pkg::*;
#(
    localparam int unsigned CountW = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      valid,
    input  mtp_fb_pair_t              pair,
    input  logic                      pair_valid,
    input  logic         [CountW-1:0] flat_len,
    output logic                      sat0,
    output logic                      sat1,
    output logic         [CountW-1:0] sat_count,
    output logic         [CountW-1:0] drop_count,
    output logic                      flat
);

  localparam logic signed [FeedbackW-1:0] MaxCode = $signed({1'b0, {(FeedbackW - 1) {1'b1}}});
  localparam logic signed [FeedbackW-1:0] MinCode = $signed({1'b1, {(FeedbackW - 1) {1'b0}}});

  mtp_fb_iq_t last_q;
  logic flags_valid_q;
  logic drop_q;
  logic same0_q;
  logic same1_q;
  logic [CountW-1:0] run_q;
  logic [CountW-1:0] run0;
  logic [CountW-1:0] run1;
  logic [CountW-1:0] run0_q;
  logic [CountW-1:0] run1_q;
  logic runs_valid_q;

  function automatic logic full_scale(mtp_fb_iq_t sample);
    return sample.i == MaxCode || sample.i == MinCode || sample.q == MaxCode || sample.q == MinCode;
  endfunction

  // Per-sample flags
  always_ff @(posedge clk) begin
    sat0 <= pair_valid && full_scale(pair.s0);
    sat1 <= pair_valid && full_scale(pair.s1);
    drop_q <= !pair_valid;
    same0_q <= pair.s0 == last_q;
    same1_q <= pair.s1 == pair.s0;
    last_q <= pair.s1;
  end

  // A dropped pair ends the run, and the first pair of a capture sees a run of zero
  always_comb begin
    run0 = '0;
    run1 = '0;
    if (!drop_q) begin
      run0 = same0_q ? run_q + CountW'(1'b1) : CountW'(1'b1);
      run1 = same1_q ? (same0_q ? run_q + CountW'(2'd2) : CountW'(2'd2)) : CountW'(1'b1);
    end
  end

  always_ff @(posedge clk) begin
    run0_q <= run0;
    run1_q <= run1;
  end

  // Counts and runs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_valid_q <= 1'b0;
      runs_valid_q <= 1'b0;
      sat_count <= '0;
      drop_count <= '0;
      run_q <= '0;
      flat <= 1'b0;
    end else if (clear) begin
      flags_valid_q <= 1'b0;
      runs_valid_q <= 1'b0;
      sat_count <= '0;
      drop_count <= '0;
      run_q <= '0;
      flat <= 1'b0;
    end else begin
      flags_valid_q <= valid;
      runs_valid_q  <= flags_valid_q;
      if (flags_valid_q) begin
        sat_count <= sat_count + CountW'(sat0) + CountW'(sat1);
        drop_count <= drop_count + (drop_q ? CountW'(2'd2) : '0);
        run_q <= run1;
      end
      if (runs_valid_q && (run0_q > flat_len || run1_q > flat_len)) begin
        flat <= 1'b1;
      end
    end
  end

endmodule
