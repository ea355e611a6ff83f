// Fine score search of one fine pass. The lag power search hands over the
// lanes one at a time, and we keep the phase with the largest P(F(p)) / E(p)
// by testing the sign of P(F(a)) E(b) - P(F(b)) E(a) for each candidate a
// against the best b. The two 98-bit products are formed in 14-bit digits, one
// digit pair of each per clock, and summed column by column with a signed
// carry, so a comparison takes 15 clocks and the next lane is issued to arrive
// just as it ends.
module mtp_align_score
  import mtp_pkg::*;
  import mtp_align_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       enable,
    input  logic                       issue_valid,
    input  logic        [LaneIdxW-1:0] issue_lane,
    input  logic        [ EnergyW-1:0] energy     [CorrLanes],
    input  logic                       lane_valid,
    input  logic        [  PowerW-1:0] lane_power,
    input  logic signed [    TagW-1:0] lane_tag,
    input  logic                       search_done,
    output logic                       hold,
    output logic                       done,
    output logic signed [  PhaseW-1:0] best_phase
);

  localparam int unsigned DigitW = 14;
  localparam int unsigned PowerDigits = FinePowerW / DigitW;
  localparam int unsigned EnergyDigits = EnergyW / DigitW;
  localparam int unsigned Columns = PowerDigits + EnergyDigits - 1;
  localparam int unsigned Pairs = PowerDigits * EnergyDigits;
  localparam int unsigned DigitIdxW = $clog2(PowerDigits);
  localparam int unsigned ProductW = 2 * DigitW;
  localparam int unsigned DiffW = ProductW + 1;
  localparam int unsigned ColumnW = DiffW + 2;
  localparam int unsigned DecideStep = Pairs + 2;
  localparam int unsigned IssueStep = DecideStep - PowerLatency;
  localparam int unsigned StepW = $clog2(DecideStep + 1);

  typedef logic [DigitW-1:0] digit_t;
  typedef logic [ProductW-1:0] product_t;
  typedef logic [FinePowerW-1:0] power_t;
  typedef logic [EnergyW-1:0] energy_t;

  typedef struct packed {
    logic [DigitIdxW-1:0] power;
    logic [DigitIdxW-1:0] energy;
    logic                 column;
  } pair_t;

  typedef pair_t [Pairs-1:0] schedule_t;

  // Digit pairs in order of weight, with the first pair of each column marked
  function automatic schedule_t schedule();
    schedule_t pairs;
    int unsigned index;
    logic first;
    pairs = '0;
    index = 0;
    for (int column = 0; column < Columns; column++) begin
      first = 1'b1;
      for (int j = 0; j < EnergyDigits; j++) begin
        if (column >= j && column - j < PowerDigits) begin
          pairs[index].power = DigitIdxW'(column - j);
          pairs[index].energy = DigitIdxW'(j);
          pairs[index].column = first;
          first = 1'b0;
          index++;
        end
      end
    end
    return pairs;
  endfunction

  localparam schedule_t Schedule = schedule();

  // Candidate and best
  power_t candidate_power_q;
  energy_t candidate_energy_q;
  logic signed [PhaseW-1:0] candidate_phase_q;
  power_t best_power_q;
  energy_t best_energy_q;
  logic [LaneIdxW-1:0] lane_q;
  energy_t lane_energy;

  assign lane_energy = energy[lane_q];

  // Search control
  logic inflight_q;
  logic best_valid_q;
  logic comparing_q;
  logic ending_q;
  logic [StepW-1:0] step_q;
  logic decide;
  logic wins;

  // The next lane is issued PowerLatency clocks before the decision, so its
  // power arrives in the cycle that frees the candidate registers.
  assign decide = comparing_q && (step_q == StepW'(DecideStep));
  assign hold   = enable && (inflight_q || (comparing_q && (step_q < StepW'(IssueStep))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= 1'b0;
      best_valid_q <= 1'b0;
      comparing_q <= 1'b0;
      ending_q <= 1'b0;
      step_q <= '0;
      done <= 1'b0;
    end else if (!enable) begin
      inflight_q <= 1'b0;
      best_valid_q <= 1'b0;
      comparing_q <= 1'b0;
      ending_q <= 1'b0;
      step_q <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (issue_valid) begin
        inflight_q <= 1'b1;
      end

      if (decide) begin
        comparing_q <= 1'b0;
      end else if (comparing_q) begin
        step_q <= step_q + 1'b1;
      end

      if (lane_valid) begin
        inflight_q <= 1'b0;
        if (best_valid_q) begin
          comparing_q <= 1'b1;
          step_q <= '0;
        end else begin
          best_valid_q <= 1'b1;
        end
      end

      if (search_done) begin
        ending_q <= 1'b1;
      end else if (ending_q && !comparing_q && !inflight_q) begin
        ending_q <= 1'b0;
        done <= 1'b1;
      end
    end
  end

  // Lane of the issue in flight, whose energy is read when its power arrives
  always_ff @(posedge clk) begin
    if (issue_valid) begin
      lane_q <= issue_lane;
    end
  end

  // The first lane of a pass becomes the best without a comparison.
  always_ff @(posedge clk) begin
    if (lane_valid && best_valid_q) begin
      candidate_power_q  <= FinePowerW'(lane_power);
      candidate_energy_q <= lane_energy;
      candidate_phase_q  <= PhaseW'(lane_tag);
    end

    if (lane_valid && !best_valid_q) begin
      best_power_q  <= FinePowerW'(lane_power);
      best_energy_q <= lane_energy;
      best_phase    <= PhaseW'(lane_tag);
    end else if (decide && wins) begin
      best_power_q  <= candidate_power_q;
      best_energy_q <= candidate_energy_q;
      best_phase    <= candidate_phase_q;
    end
  end

  // Digit products, candidate power with best energy and best power with candidate energy
  pair_t pair;
  logic pair_issue;
  digit_t candidate_power_digit;
  digit_t candidate_energy_digit;
  digit_t best_power_digit;
  digit_t best_energy_digit;
  product_t candidate_term_q;
  product_t best_term_q;
  logic term_valid_q;
  logic term_column_q;

  assign pair_issue = comparing_q && (step_q < StepW'(Pairs));
  assign pair = pair_issue ? Schedule[step_q] : '0;
  assign candidate_power_digit = candidate_power_q[pair.power*DigitW+:DigitW];
  assign best_power_digit = best_power_q[pair.power*DigitW+:DigitW];
  assign candidate_energy_digit = candidate_energy_q[pair.energy*DigitW+:DigitW];
  assign best_energy_digit = best_energy_q[pair.energy*DigitW+:DigitW];

  always_ff @(posedge clk) begin
    candidate_term_q <= candidate_power_digit * best_energy_digit;
    best_term_q <= best_power_digit * candidate_energy_digit;
    term_column_q <= pair.column;
  end

  // Difference of the two terms
  logic signed [DiffW-1:0] diff_q;
  logic diff_valid_q;
  logic diff_column_q;

  always_ff @(posedge clk) begin
    diff_q <= $signed({1'b0, candidate_term_q}) - $signed({1'b0, best_term_q});
    diff_column_q <= term_column_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
      diff_valid_q <= 1'b0;
    end else begin
      term_valid_q <= pair_issue;
      diff_valid_q <= term_valid_q;
    end
  end

  // Column sums with a signed carry. The low digit of each finished column
  // only matters for a tie in the top column, so we keep whether any was set.
  logic signed [ColumnW-1:0] column_sum_q;
  logic low_set_q;

  always_ff @(posedge clk) begin
    if (lane_valid) begin
      column_sum_q <= '0;
      low_set_q <= 1'b0;
    end else if (diff_valid_q) begin
      if (diff_column_q) begin
        column_sum_q <= (column_sum_q >>> DigitW) + ColumnW'(diff_q);
        low_set_q <= low_set_q || (column_sum_q[DigitW-1:0] != '0);
      end else begin
        column_sum_q <= column_sum_q + ColumnW'(diff_q);
      end
    end
  end

  // A best of zero energy scores 0, so any candidate with power beats it.
  always_comb begin
    if (best_energy_q == '0) begin
      wins = candidate_power_q != '0;
    end else begin
      wins = !column_sum_q[ColumnW-1] && ((column_sum_q != '0) || low_set_q);
    end
  end

`ifndef SYNTHESIS
  a_lane_expected :
  assert property (@(posedge clk) disable iff (!rst_n) enable && lane_valid |-> inflight_q);

  a_lane_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) enable && lane_valid |-> !comparing_q || decide);

  a_power_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable && lane_valid |-> lane_power[PowerW-1:FinePowerW] == '0);

  a_zero_energy_zero_power :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable && lane_valid && lane_energy == '0 |-> lane_power == '0);

  a_drained_at_decide :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> !term_valid_q && !diff_valid_q);

  a_tag_is_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable && lane_valid |-> lane_tag == TagW'(PhaseW'(lane_tag)));

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
`endif

endmodule
