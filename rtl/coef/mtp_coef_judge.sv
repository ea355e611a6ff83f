// Judge arithmetic of the coefficient manager. On start it loads the
// measurement, the scatter term and the chain's baseline, trial and earlier
// measurement, then runs a fixed schedule of 31 operations through the shared
// multiply-add chain (a * b + c, two roundings), issuing every operation as
// soon as its operands are back. When the schedule ends it raises done with
// every candidate value and the comparisons, and the job controller picks the
// case.
module mtp_coef_judge
  import mtp_pkg::*;
#(
    parameter int unsigned TagW = 9
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic abort,

    input mtp_fp_t               x,
    input mtp_fp_t               sigma,
    input mtp_fp_t               scatter,
    input logic    [CapLenW-1:0] cap_len,
    input mtp_fp_t               base_sum,
    input mtp_fp_t               base_var,
    input logic    [        3:0] base_count,
    input mtp_fp_t               trial_sum,
    input mtp_fp_t               trial_var,
    input logic    [        3:0] trial_count,
    input mtp_fp_t               meas_x,
    input mtp_fp_t               meas_var,

    // Multiply-add chain
    output logic               op_valid,
    output mtp_fp_t            op_a,
    output mtp_fp_t            op_b,
    output mtp_fp_t            op_c,
    output logic    [TagW-1:0] op_tag,
    input  logic               res_valid,
    input  logic    [TagW-1:0] res_tag,
    input  mtp_fp_t            res_value,

    output logic    busy,
    output logic    done,
    output mtp_fp_t variance,
    output mtp_fp_t new_trial_sum,
    output mtp_fp_t new_trial_var,
    output mtp_fp_t trial_mean,
    output mtp_fp_t form_sum,
    output mtp_fp_t form_var,
    output mtp_fp_t form_mean,
    output mtp_fp_t grow_sum,
    output mtp_fp_t grow_var,
    output mtp_fp_t grow_mean,
    output logic    form_ok,
    output logic    disagree,
    output logic    worse,
    output logic    better
);

  localparam int unsigned Regs = 64;
  localparam int unsigned RegW = $clog2(Regs);
  localparam int unsigned SrcW = 7;
  localparam int unsigned StepW = 7;
  localparam logic [StepW-1:0] LastStep = StepW'(FpMulLatency + FpAddLatency + 65);

  // Inputs, loaded at start
  localparam logic [RegW-1:0] RX = 6'd0;
  localparam logic [RegW-1:0] RSigma = 6'd1;
  localparam logic [RegW-1:0] RScatter = 6'd2;
  localparam logic [RegW-1:0] RScale = 6'd3;
  localparam logic [RegW-1:0] RBaseSum = 6'd4;
  localparam logic [RegW-1:0] RBaseVar = 6'd5;
  localparam logic [RegW-1:0] RBaseInv = 6'd6;
  localparam logic [RegW-1:0] RBaseInvSq = 6'd7;
  localparam logic [RegW-1:0] RGrowInv = 6'd8;
  localparam logic [RegW-1:0] RTrialSum = 6'd9;
  localparam logic [RegW-1:0] RTrialVar = 6'd10;
  localparam logic [RegW-1:0] RTrialInv = 6'd11;
  localparam logic [RegW-1:0] RTrialInvSq = 6'd12;
  localparam logic [RegW-1:0] RMeasX = 6'd13;
  localparam logic [RegW-1:0] RMeasVar = 6'd14;

  // Results of the chain
  localparam logic [RegW-1:0] RBaseMean = 6'd16;
  localparam logic [RegW-1:0] RSigmaSq = 6'd17;
  localparam logic [RegW-1:0] RBaseMeanVar = 6'd18;
  localparam logic [RegW-1:0] RNewSum = 6'd19;
  localparam logic [RegW-1:0] RGrowSum = 6'd20;
  localparam logic [RegW-1:0] RMeasLimit = 6'd21;
  localparam logic [RegW-1:0] RXLimit = 6'd22;
  localparam logic [RegW-1:0] RFormSum = 6'd23;
  localparam logic [RegW-1:0] RBaseQ = 6'd24;
  localparam logic [RegW-1:0] RQ = 6'd25;
  localparam logic [RegW-1:0] RLimit = 6'd26;
  localparam logic [RegW-1:0] RError = 6'd27;
  localparam logic [RegW-1:0] RBaseVarScaled = 6'd28;
  localparam logic [RegW-1:0] RTrialMean = 6'd29;
  localparam logic [RegW-1:0] RGrowMean = 6'd30;
  localparam logic [RegW-1:0] RFormMean = 6'd31;
  localparam logic [RegW-1:0] RBaseW = 6'd32;
  localparam logic [RegW-1:0] RW = 6'd33;
  localparam logic [RegW-1:0] RErrorSq = 6'd34;
  localparam logic [RegW-1:0] RDiff = 6'd35;
  localparam logic [RegW-1:0] RBaseV = 6'd36;
  localparam logic [RegW-1:0] RV = 6'd37;
  localparam logic [RegW-1:0] RDiffSq = 6'd38;
  localparam logic [RegW-1:0] RCheckVar = 6'd39;
  localparam logic [RegW-1:0] RNewVar = 6'd40;
  localparam logic [RegW-1:0] RFormVar = 6'd41;
  localparam logic [RegW-1:0] RGrowVar = 6'd42;
  localparam logic [RegW-1:0] RCheckVarNine = 6'd43;
  localparam logic [RegW-1:0] RTrialMeanVar = 6'd44;
  localparam logic [RegW-1:0] RVar = 6'd45;
  localparam logic [RegW-1:0] RVarNine = 6'd46;

  // Constant sources, numbered above the registers
  localparam logic [SrcW-1:0] KOne = 7'd64;
  localparam logic [SrcW-1:0] KMinusOne = 7'd65;
  localparam logic [SrcW-1:0] KMinusZero = 7'd66;
  localparam logic [SrcW-1:0] KOneDb = 7'd67;
  localparam logic [SrcW-1:0] KTwoDb = 7'd68;
  localparam logic [SrcW-1:0] KNine = 7'd69;
  localparam logic [SrcW-1:0] KHalf = 7'd70;

  // 10^0.1 and 10^0.2 rounded to single
  localparam mtp_fp_t FpOne = 32'h3f80_0000;
  localparam mtp_fp_t FpMinusOne = 32'hbf80_0000;
  localparam mtp_fp_t FpMinusZero = 32'h8000_0000;
  localparam mtp_fp_t FpOneDb = 32'h3fa1_2478;
  localparam mtp_fp_t FpTwoDb = 32'h3fca_ddc8;
  localparam mtp_fp_t FpNine = 32'h4110_0000;
  localparam mtp_fp_t FpHalf = 32'h3f00_0000;

  function automatic logic [SrcW-1:0] reg_src(logic [RegW-1:0] r);
    reg_src = {1'b0, r};
  endfunction

  // inv(k) and inv(k) * inv(k), both rounded to single, for k = 1 .. 8
  function automatic mtp_fp_t inverse(logic [3:0] k);
    case (k)
      4'd2: inverse = 32'h3f00_0000;
      4'd3: inverse = 32'h3eaa_aaab;
      4'd4: inverse = 32'h3e80_0000;
      4'd5: inverse = 32'h3e4c_cccd;
      4'd6: inverse = 32'h3e2a_aaab;
      4'd7: inverse = 32'h3e12_4925;
      4'd8: inverse = 32'h3e00_0000;
      default: inverse = 32'h3f80_0000;
    endcase
  endfunction

  function automatic mtp_fp_t inverse_sq(logic [3:0] k);
    case (k)
      4'd2: inverse_sq = 32'h3e80_0000;
      4'd3: inverse_sq = 32'h3de3_8e3a;
      4'd4: inverse_sq = 32'h3d80_0000;
      4'd5: inverse_sq = 32'h3d23_d70b;
      4'd6: inverse_sq = 32'h3ce3_8e3a;
      4'd7: inverse_sq = 32'h3ca7_2f06;
      4'd8: inverse_sq = 32'h3c80_0000;
      default: inverse_sq = 32'h3f80_0000;
    endcase
  endfunction

  // s of 2,048, 4,096 and 8,192 samples, with code 3 taken as 2
  function automatic mtp_fp_t length_scale(logic [CapLenW-1:0] code);
    case (code)
      2'd0: length_scale = 32'h3f80_0000;
      2'd1: length_scale = 32'h3f00_0000;
      default: length_scale = 32'h3e80_0000;
    endcase
  endfunction

  // Schedule
  typedef struct packed {
    logic            valid;
    logic [SrcW-1:0] a;
    logic [SrcW-1:0] b;
    logic [SrcW-1:0] c;
    logic [RegW-1:0] dst;
  } op_t;

  function automatic op_t make_op(logic [SrcW-1:0] a, logic [SrcW-1:0] b, logic [SrcW-1:0] c,
                                  logic [RegW-1:0] dst);
    make_op = '{valid: 1'b1, a: a, b: b, c: c, dst: dst};
  endfunction

  // A result is readable FpMulLatency + FpAddLatency + 2 (9) clocks after its
  // operation, and the steps below are spaced for exactly that.

  function automatic op_t schedule(logic [StepW-1:0] step);
    case (step)
      // Sums, means and pair limits
      7'd0: schedule = make_op(reg_src(RBaseSum), reg_src(RBaseInv), KMinusZero, RBaseMean);
      7'd1: schedule = make_op(reg_src(RSigma), reg_src(RSigma), KMinusZero, RSigmaSq);
      7'd2: schedule = make_op(reg_src(RBaseVar), reg_src(RBaseInvSq), KMinusZero, RBaseMeanVar);
      7'd3: schedule = make_op(reg_src(RX), KOne, reg_src(RTrialSum), RNewSum);
      7'd4: schedule = make_op(reg_src(RX), KOne, reg_src(RBaseSum), RGrowSum);
      7'd5: schedule = make_op(reg_src(RMeasX), KOneDb, KMinusZero, RMeasLimit);
      7'd6: schedule = make_op(reg_src(RX), KOneDb, KMinusZero, RXLimit);
      7'd7: schedule = make_op(reg_src(RMeasX), KOne, reg_src(RX), RFormSum);

      // Scatter terms, limits and means
      7'd9:  schedule = make_op(reg_src(RBaseMean), reg_src(RScatter), KMinusZero, RBaseQ);
      7'd10: schedule = make_op(reg_src(RX), reg_src(RScatter), KMinusZero, RQ);
      7'd11: schedule = make_op(reg_src(RBaseMean), KOneDb, KMinusZero, RLimit);
      7'd12: schedule = make_op(reg_src(RBaseMean), KMinusOne, reg_src(RX), RError);
      7'd13: schedule = make_op(reg_src(RBaseMeanVar), KTwoDb, KMinusZero, RBaseVarScaled);
      7'd14: schedule = make_op(reg_src(RNewSum), reg_src(RTrialInv), KMinusZero, RTrialMean);
      7'd15: schedule = make_op(reg_src(RGrowSum), reg_src(RGrowInv), KMinusZero, RGrowMean);
      7'd16: schedule = make_op(reg_src(RFormSum), KHalf, KMinusZero, RFormMean);
      7'd18: schedule = make_op(reg_src(RBaseQ), reg_src(RScale), KMinusZero, RBaseW);
      7'd19: schedule = make_op(reg_src(RQ), reg_src(RScale), KMinusZero, RW);
      7'd21: schedule = make_op(reg_src(RError), reg_src(RError), KMinusZero, RErrorSq);
      7'd23: schedule = make_op(reg_src(RLimit), KMinusOne, reg_src(RTrialMean), RDiff);

      // Capture variances
      7'd27: schedule = make_op(reg_src(RBaseQ), reg_src(RBaseW), reg_src(RSigmaSq), RBaseV);
      7'd28: schedule = make_op(reg_src(RQ), reg_src(RW), reg_src(RSigmaSq), RV);
      7'd32: schedule = make_op(reg_src(RDiff), reg_src(RDiff), KMinusZero, RDiffSq);
      7'd36: schedule = make_op(reg_src(RBaseV), KOne, reg_src(RBaseMeanVar), RCheckVar);
      7'd37: schedule = make_op(reg_src(RV), KOne, reg_src(RTrialVar), RNewVar);
      7'd38: schedule = make_op(reg_src(RMeasVar), KOne, reg_src(RV), RFormVar);
      7'd39: schedule = make_op(reg_src(RV), KOne, reg_src(RBaseVar), RGrowVar);

      // Test variances
      7'd45: schedule = make_op(reg_src(RCheckVar), KNine, KMinusZero, RCheckVarNine);
      7'd46: schedule = make_op(reg_src(RNewVar), reg_src(RTrialInvSq), KMinusZero, RTrialMeanVar);
      7'd55: schedule = make_op(reg_src(RTrialMeanVar), KOne, reg_src(RBaseVarScaled), RVar);
      7'd64: schedule = make_op(reg_src(RVar), KNine, KMinusZero, RVarNine);
      default: schedule = '0;
    endcase
  endfunction

  if (FpMulLatency + FpAddLatency != 7) begin : g_bad_latency
    $error("mtp_coef_judge: the schedule is spaced for a multiply-add latency of 7");
  end

  // Sequencer
  // Every run numbers its operations, and an abort moves the number on, because an aborted
  // run leaves up to eight results in the chain. Only results of the current run are taken.
  localparam int unsigned RunW = 2;

  if (TagW <= RegW + RunW) begin : g_bad_tag
    $error("mtp_coef_judge: the tag must hold the register and the run number");
  end

  logic running_q;
  logic [StepW-1:0] step_q;
  logic done_q;
  logic [RunW-1:0] run_q;
  logic take_result;
  mtp_fp_t value_q[Regs];
  op_t op;

  assign op = running_q ? schedule(step_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      step_q <= '0;
      done_q <= 1'b0;
      run_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (abort) begin
        running_q <= 1'b0;
        run_q <= run_q + 1'b1;
      end else if (start) begin
        running_q <= 1'b1;
        step_q <= '0;
        run_q <= run_q + 1'b1;
      end else if (running_q) begin
        step_q <= step_q + StepW'(1);
        if (step_q == LastStep) begin
          running_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  // Comparisons
  function automatic logic is_nan(logic [30:0] magnitude);
    is_nan = (magnitude[30:23] == 8'hff) && (magnitude[22:0] != '0);
  endfunction

  function automatic logic is_zero(logic [7:0] exponent);
    is_zero = exponent == 8'h00;
  endfunction

  // a > b for values that are not NaN, with +0 equal to -0
  function automatic logic greater(mtp_fp_t a, mtp_fp_t b);
    logic [31:0] key_a;
    logic [31:0] key_b;
    key_a = a[31] ? ~a : {1'b1, a[30:0]};
    key_b = b[31] ? ~b : {1'b1, b[30:0]};
    if (is_nan(a[30:0]) || is_nan(b[30:0]) || (is_zero(a[30:23]) && is_zero(b[30:23]))) begin
      greater = 1'b0;
    end else begin
      greater = key_a > key_b;
    end
  endfunction

  function automatic logic less_equal(mtp_fp_t a, mtp_fp_t b);
    less_equal = !is_nan(a[30:0]) && !is_nan(b[30:0]) && !greater(a, b);
  endfunction

  // Value registers hold data only
  always_ff @(posedge clk) begin
    if (start) begin
      value_q[RX] <= x;
      value_q[RSigma] <= sigma;
      value_q[RScatter] <= scatter;
      value_q[RScale] <= length_scale(cap_len);
      value_q[RBaseSum] <= base_sum;
      value_q[RBaseVar] <= base_var;
      value_q[RBaseInv] <= inverse(base_count);
      value_q[RBaseInvSq] <= inverse_sq(base_count);
      value_q[RGrowInv] <= inverse(base_count + 4'd1);
      value_q[RTrialSum] <= trial_sum;
      value_q[RTrialVar] <= trial_var;
      value_q[RTrialInv] <= inverse(trial_count + 4'd1);
      value_q[RTrialInvSq] <= inverse_sq(trial_count + 4'd1);
      value_q[RMeasX] <= meas_x;
      value_q[RMeasVar] <= meas_var;
    end
    if (take_result) begin
      value_q[res_tag[RegW-1:0]] <= res_value;
    end
  end

  function automatic mtp_fp_t source(logic [SrcW-1:0] src, mtp_fp_t regs[Regs]);
    case (src)
      KOne: source = FpOne;
      KMinusOne: source = FpMinusOne;
      KMinusZero: source = FpMinusZero;
      KOneDb: source = FpOneDb;
      KTwoDb: source = FpTwoDb;
      KNine: source = FpNine;
      KHalf: source = FpHalf;
      default: source = regs[src[RegW-1:0]];
    endcase
  endfunction

  assign op_valid = op.valid;
  assign op_a = source(op.a, value_q);
  assign op_b = source(op.b, value_q);
  assign op_c = source(op.c, value_q);
  assign op_tag = TagW'({run_q, op.dst});
  assign take_result = res_valid && (res_tag[RegW+:RunW] == run_q);

  // Outcomes
  mtp_fp_t diff;
  logic wide;
  logic unused_tag;

  assign unused_tag = ^res_tag[TagW-1:RegW+RunW];

  assign diff = value_q[RDiff];
  assign wide = greater(value_q[RDiffSq], value_q[RVarNine]);

  assign busy = running_q;
  assign done = done_q;
  assign variance = value_q[RV];
  assign new_trial_sum = value_q[RNewSum];
  assign new_trial_var = value_q[RNewVar];
  assign trial_mean = value_q[RTrialMean];
  assign form_sum = value_q[RFormSum];
  assign form_var = value_q[RFormVar];
  assign form_mean = value_q[RFormMean];
  assign grow_sum = value_q[RGrowSum];
  assign grow_var = value_q[RGrowVar];
  assign grow_mean = value_q[RGrowMean];
  assign form_ok = less_equal(
      value_q[RX], value_q[RMeasLimit]
  ) && less_equal(
      value_q[RMeasX], value_q[RXLimit]
  );
  assign disagree = greater(value_q[RErrorSq], value_q[RCheckVarNine]);
  assign worse = wide && !is_nan(diff[30:0]) && !is_zero(diff[30:23]) && !diff[31];
  assign better = wide && !is_nan(diff[30:0]) && !is_zero(diff[30:23]) && diff[31];

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !running_q)
  else $error("mtp_coef_judge: start while the schedule runs");

  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> res_tag[RegW-1:0] >= RBaseMean && res_tag[RegW-1:0] <= RVarNine)
  else $error("mtp_coef_judge: result for an input register");

  // The last result lands in the last step, so none is taken outside a run
  assert property (@(posedge clk) disable iff (!rst_n) take_result |-> running_q)
  else $error("mtp_coef_judge: result taken outside a run");
`endif

endmodule
