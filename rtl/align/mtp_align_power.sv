// Lag power search over the correlator lanes. After each pass the lanes are
// taken one per clock through a shared squarer, and the running maximum, its
// tag (lag or phase) and the sum of the lag powers are kept across the passes
// of one search. On finish the confidence lg(P_max) + lg(R) - lg(P_sum) is
// formed. Every wide sum is split into 32-bit halves with a registered carry.
// In a fine search the score search holds the issue and takes each lane's
// power from the end of the pipeline.
module mtp_align_power
  import mtp_pkg::*;
  import mtp_align_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        start,
    input  logic                        hold,
    input  logic signed [     AccW-1:0] acc_re     [CorrLanes],
    input  logic signed [     AccW-1:0] acc_im     [CorrLanes],
    input  logic        [CorrLanes-1:0] lane_active,
    input  logic signed [     TagW-1:0] tag_base,
    input  logic                        tag_wide,
    input  logic        [     LagW-1:0] range_lags,
    output logic                        done,
    output logic signed [     TagW-1:0] best_tag,
    output logic                        issue_valid,
    output logic        [ LaneIdxW-1:0] issue_lane,
    output logic                        lane_valid,
    output logic        [   PowerW-1:0] lane_power,
    output logic signed [     TagW-1:0] lane_tag,
    input  logic                        finish,
    output logic                        conf_valid,
    output logic        [    ConfW-1:0] conf
);

  localparam int unsigned PowerShift = 14;
  localparam int unsigned ShiftedW = AccW - PowerShift;
  localparam int unsigned MagW = 28;
  localparam int unsigned DigitW = MagW / 2;
  localparam int unsigned SquareW = 2 * DigitW;
  localparam int unsigned PartW = SquareW + 1;
  localparam int unsigned WordW = 32;
  localparam int unsigned HighW = PowerW - WordW;
  localparam int unsigned SumHighW = PowerSumW - WordW;
  localparam int unsigned PipeDepth = PowerLatency;
  localparam int unsigned ExpW = 7;
  localparam int unsigned FracW = 8;

  typedef logic signed [ShiftedW-1:0] shifted_t;
  typedef logic [MagW-1:0] mag_t;
  typedef logic [SquareW-1:0] square_t;
  typedef logic [PartW-1:0] part_t;

  // Leading one and the eight bits below it
  function automatic logic [LgW-1:0] lg(input logic [PowerSumW-1:0] x);
    logic [ExpW-1:0] exponent;
    // Only the eight bits below the leading one are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PowerSumW-1:0] aligned;
    /* verilator lint_on UNUSEDSIGNAL */
    exponent = '0;
    for (int i = 0; i < PowerSumW; i++) begin
      if (x[i]) begin
        exponent = ExpW'(i);
      end
    end
    aligned = x << (ExpW'(PowerSumW - 1) - exponent);
    return {exponent, aligned[PowerSumW-2-:FracW]};
  endfunction

  // Lane issue
  logic running_q;
  logic [LaneIdxW-1:0] lane_q;
  logic issue;
  logic issue_last;

  assign issue = running_q && !hold;
  assign issue_last = issue && (&lane_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      lane_q <= '0;
    end else if (start) begin
      running_q <= 1'b1;
      lane_q <= '0;
    end else if (issue) begin
      lane_q <= lane_q + 1'b1;
      if (&lane_q) begin
        running_q <= 1'b0;
      end
    end
  end

  // Valid and last along the pipeline
  logic [PipeDepth-1:0] valid_q;
  logic [PipeDepth-1:0] last_q;
  logic update_valid;

  assign update_valid = valid_q[PipeDepth-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[PipeDepth-2:0], issue && lane_active[lane_q]};
      last_q  <= {last_q[PipeDepth-2:0], issue_last};
    end
  end

  // Lane select and scale
  shifted_t re0_q;
  shifted_t im0_q;
  logic [LaneIdxW-1:0] lane0_q;

  always_ff @(posedge clk) begin
    re0_q   <= shifted_t'(acc_re[lane_q] >>> PowerShift);
    im0_q   <= shifted_t'(acc_im[lane_q] >>> PowerShift);
    lane0_q <= lane_q;
  end

  // Magnitudes and the tag
  mag_t re1_q;
  mag_t im1_q;
  logic signed [TagW-1:0] tag_q[1:PipeDepth-1];
  shifted_t re_abs;
  shifted_t im_abs;

  assign re_abs = re0_q[ShiftedW-1] ? -re0_q : re0_q;
  assign im_abs = im0_q[ShiftedW-1] ? -im0_q : im0_q;

  always_ff @(posedge clk) begin
    re1_q <= MagW'(re_abs);
    im1_q <= MagW'(im_abs);
    tag_q[1] <= tag_base + (tag_wide ? TagW'({lane0_q, 2'b00}) : TagW'(lane0_q));
    for (int s = 2; s < PipeDepth; s++) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  // Partial squares, high and low 14-bit digits
  square_t re_hh_q;
  square_t re_hl_q;
  square_t re_ll_q;
  square_t im_hh_q;
  square_t im_hl_q;
  square_t im_ll_q;

  always_ff @(posedge clk) begin
    re_hh_q <= re1_q[MagW-1:DigitW] * re1_q[MagW-1:DigitW];
    re_hl_q <= re1_q[MagW-1:DigitW] * re1_q[DigitW-1:0];
    re_ll_q <= re1_q[DigitW-1:0] * re1_q[DigitW-1:0];
    im_hh_q <= im1_q[MagW-1:DigitW] * im1_q[MagW-1:DigitW];
    im_hl_q <= im1_q[MagW-1:DigitW] * im1_q[DigitW-1:0];
    im_ll_q <= im1_q[DigitW-1:0] * im1_q[DigitW-1:0];
  end

  // P = H << 28 + M << 15 + L
  part_t high_q;
  part_t mid_q;
  part_t low_q;

  always_ff @(posedge clk) begin
    high_q <= PartW'(re_hh_q) + PartW'(im_hh_q);
    mid_q  <= PartW'(re_hl_q) + PartW'(im_hl_q);
    low_q  <= PartW'(re_ll_q) + PartW'(im_ll_q);
  end

  localparam int unsigned MidSplit = WordW - (DigitW + 1);
  localparam int unsigned HighSplit = WordW - 2 * DigitW;

  logic [WordW:0] word1_q;
  logic [HighW:0] upper1_q;
  logic [HighSplit-1:0] high_low1_q;

  always_ff @(posedge clk) begin
    word1_q <= (WordW + 1)'(low_q) + (WordW + 1)'({mid_q[MidSplit-1:0], (DigitW + 1)'(0)});
    upper1_q <= (HighW + 1)'(high_q[PartW-1:HighSplit]) + (HighW + 1)'(mid_q[PartW-1:MidSplit]);
    high_low1_q <= high_q[HighSplit-1:0];
  end

  logic [WordW:0] word2_q;
  logic [HighW:0] upper2_q;

  always_ff @(posedge clk) begin
    word2_q  <= (WordW + 1)'(word1_q[WordW-1:0]) + (WordW + 1)'({high_low1_q, (2 * DigitW)'(0)});
    upper2_q <= upper1_q + (HighW + 1)'(word1_q[WordW]);
  end

  logic [HighW-1:0] power_high_q;
  logic [WordW-1:0] power_low_q;

  always_ff @(posedge clk) begin
    power_high_q <= HighW'(upper2_q + (HighW + 1)'(word2_q[WordW]));
    power_low_q  <= word2_q[WordW-1:0];
  end

  // Lanes to the score search
  assign issue_valid = issue && lane_active[lane_q];
  assign issue_lane = lane_q;
  assign lane_valid = update_valid;
  assign lane_power = {power_high_q, power_low_q};
  assign lane_tag = tag_q[PipeDepth-1];

  // The first maximum of a search must replace the cleared one even at zero
  // power, so a search whose lanes all give zero still reports its lowest tag.
  logic seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
    end else if (clear) begin
      seen_q <= 1'b0;
    end else if (update_valid) begin
      seen_q <= 1'b1;
    end
  end

  // Running maximum, lowest tag on a tie, and the split sum
  logic [HighW-1:0] max_high_q;
  logic [WordW-1:0] max_low_q;
  logic [WordW:0] sum_low_q;
  logic [SumHighW-1:0] sum_high_q;
  logic greater;

  assign greater = (power_high_q > max_high_q) || ((power_high_q == max_high_q) && (power_low_q > max_low_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_high_q <= '0;
      max_low_q  <= '0;
      best_tag   <= '0;
      sum_low_q  <= '0;
      sum_high_q <= '0;
    end else if (clear) begin
      max_high_q <= '0;
      max_low_q  <= '0;
      best_tag   <= '0;
      sum_low_q  <= '0;
      sum_high_q <= '0;
    end else begin
      if (update_valid && (greater || !seen_q)) begin
        max_high_q <= power_high_q;
        max_low_q  <= power_low_q;
        best_tag   <= tag_q[PipeDepth-1];
      end
      sum_low_q <= {1'b0, sum_low_q[WordW-1:0]} + (update_valid ? {1'b0, power_low_q} : '0);
      sum_high_q <= sum_high_q + (update_valid ? SumHighW'(power_high_q) : '0) + SumHighW'(sum_low_q[WordW]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= last_q[PipeDepth-1];
    end
  end

  // Confidence
  logic [PowerSumW-1:0] max_value;
  logic [PowerSumW-1:0] sum_value;
  logic [LgW-1:0] range_lg_q;
  logic [LgW-1:0] max_lg_q;
  logic [LgW-1:0] sum_lg_q;
  logic max_zero_q;
  logic [ConfW:0] num_q;
  logic [LgW-1:0] sum_lg2_q;
  logic max_zero2_q;
  logic signed [ConfW+1:0] diff_q;
  logic max_zero3_q;
  logic [2:0] conf_pipe_q;

  assign max_value = PowerSumW'({max_high_q, max_low_q});
  assign sum_value = {sum_high_q, sum_low_q[WordW-1:0]};

  always_ff @(posedge clk) begin
    range_lg_q  <= lg(PowerSumW'(range_lags));
    max_lg_q    <= lg(max_value);
    sum_lg_q    <= lg(sum_value);
    max_zero_q  <= max_value == '0;
    num_q       <= (ConfW + 1)'(max_lg_q) + (ConfW + 1)'(range_lg_q);
    sum_lg2_q   <= sum_lg_q;
    max_zero2_q <= max_zero_q;
    diff_q      <= (ConfW + 2)'(num_q) - (ConfW + 2)'(sum_lg2_q);
    max_zero3_q <= max_zero2_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conf_pipe_q <= '0;
      conf_valid <= 1'b0;
      conf <= '0;
    end else begin
      conf_pipe_q <= {conf_pipe_q[1:0], finish};
      conf_valid  <= conf_pipe_q[2];
      if (conf_pipe_q[2]) begin
        conf <= (max_zero3_q || diff_q < 0) ? '0 : ConfW'(diff_q);
      end
    end
  end

`ifndef SYNTHESIS
  a_magnitude_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[0] |-> re_abs[ShiftedW-1:MagW] == '0 && im_abs[ShiftedW-1:MagW] == '0);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !running_q && valid_q == '0);

  // Searches in flight, counted for the checks below only
  logic [1:0] searches_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      searches_q <= '0;
    end else begin
      searches_q <= searches_q + 2'(start) - 2'(done);
    end
  end

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> searches_q != '0);

  a_finish_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> !running_q && valid_q == '0);

  a_sum_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |-> sum_high_q != '1);
`endif

endmodule
