// Setup of a solve: the pivot threshold tau * amax, the regularization
// lambda * amax, the inverse gain conj(G) rcp(|G|^2) and the regularized
// diagonal. It runs a fixed schedule on its own multiplier and adder and borrows
// the solver's rsqrt for one operation, so every result is taken by clock count.
module mtp_adapt_solve_setup
  import mtp_pkg::*;
(
    input  logic     clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic     start,
    input  logic     cancel,
    input  mtp_fp_t  amax,
    input  mtp_fp_t  threshold,
    input  mtp_fp_t  lambda,
    input  mtp_cfp_t gain,
    input  mtp_fp_t  diag        [MaxCoefs],
    output logic     rsqrt_valid,
    output mtp_fp_t  rsqrt_in,
    input  mtp_fp_t  rsqrt_result,
    output logic     done,
    output mtp_fp_t  thr,
    output mtp_cfp_t inverse,
    output mtp_fp_t  reg_diag    [MaxCoefs]
);

  localparam int unsigned TickW = 6;
  localparam logic [FpW-1:0] SignBit = 32'h8000_0000;

  // Schedule
  localparam int unsigned TickThr = 0;
  localparam int unsigned TickLam = 1;
  localparam int unsigned TickGainRe = 2;
  localparam int unsigned TickGainIm = 3;
  localparam int unsigned TickPower = TickGainIm + FpMulLatency + 1;
  localparam int unsigned TickRsqrt = TickPower + FpAddLatency + 1;
  localparam int unsigned TickRcp = TickRsqrt + FpRsqrtLatency + 1;
  localparam int unsigned TickInvRe = TickRcp + FpMulLatency + 1;
  localparam int unsigned TickInvIm = TickInvRe + 1;
  localparam int unsigned TickDiag = TickPower + 1;
  localparam int unsigned TickEndInv = TickInvIm + FpMulLatency;
  localparam int unsigned TickEndDiag = TickDiag + MaxCoefs - 1 + FpAddLatency;
  localparam int unsigned TickEnd = TickEndInv > TickEndDiag ? TickEndInv : TickEndDiag;

  logic running_q;
  logic [TickW-1:0] tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      tick_q <= '0;
      done <= 1'b0;
    end else begin
      done <= running_q && !cancel && 32'(tick_q) == TickEnd;
      if (start) begin
        running_q <= 1'b1;
        tick_q <= '0;
      end else if (cancel || 32'(tick_q) == TickEnd) begin
        running_q <= 1'b0;
      end else if (running_q) begin
        tick_q <= tick_q + TickW'(1);
      end
    end
  end

  // Operand selection
  mtp_fp_t lam_q;
  mtp_fp_t power_parts_q[2];
  mtp_fp_t power_q;
  mtp_fp_t rsqrt_power_q;
  mtp_fp_t rcp_q;
  logic mul_valid;
  mtp_fp_t mul_a;
  mtp_fp_t mul_b;
  mtp_fp_t mul_result;
  logic add_valid;
  mtp_fp_t add_a;
  mtp_fp_t add_b;
  mtp_fp_t add_result;
  logic [TickW-1:0] diag_tick;
  logic [TickW-1:0] diag_done_tick;

  assign diag_tick = tick_q - TickW'(TickDiag);
  assign diag_done_tick = tick_q - TickW'(TickDiag + FpAddLatency);
  assign rsqrt_valid = running_q && 32'(tick_q) == TickRsqrt;
  assign rsqrt_in = power_q;

  always_comb begin
    mul_valid = running_q;
    mul_a = gain.re;
    mul_b = rcp_q;
    case (32'(tick_q))
      TickThr: begin
        mul_a = threshold;
        mul_b = amax;
      end
      TickLam: begin
        mul_a = lambda;
        mul_b = amax;
      end
      TickGainRe: begin
        mul_a = gain.re;
        mul_b = gain.re;
      end
      TickGainIm: begin
        mul_a = gain.im;
        mul_b = gain.im;
      end
      TickRcp: begin
        mul_a = rsqrt_power_q;
        mul_b = rsqrt_power_q;
      end
      TickInvRe: ;
      TickInvIm: mul_a = gain.im;
      default:   mul_valid = 1'b0;
    endcase

    add_valid = running_q && (32'(tick_q) == TickPower || 32'(diag_tick) < MaxCoefs);
    add_a = power_parts_q[0];
    add_b = power_parts_q[1];
    if (32'(tick_q) != TickPower) begin
      add_a = diag[diag_tick[CoefIdxW-1:0]];
      add_b = lam_q;
    end
  end

  // Units
  // Results are taken by the clock count, so the valid outputs only feed the assertions
  logic mul_out_valid;
  logic add_out_valid;

  mtp_fp_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_valid),
      .a        (mul_a),
      .b        (mul_b),
      .out_valid(mul_out_valid),
      .result   (mul_result)
  );

  mtp_fp_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (add_valid),
      .a        (add_a),
      .b        (add_b),
      .sub      (1'b0),
      .out_valid(add_out_valid),
      .result   (add_result)
  );

  // Captures
  always_ff @(posedge clk) begin
    if (running_q) begin
      case (32'(tick_q))
        TickThr + FpMulLatency: thr <= mul_result;
        TickLam + FpMulLatency: lam_q <= mul_result;
        TickGainRe + FpMulLatency: power_parts_q[0] <= mul_result;
        TickGainIm + FpMulLatency: power_parts_q[1] <= mul_result;
        TickPower + FpAddLatency: power_q <= add_result;
        TickRsqrt + FpRsqrtLatency: rsqrt_power_q <= rsqrt_result;
        TickRcp + FpMulLatency: rcp_q <= mul_result;
        TickInvRe + FpMulLatency: inverse.re <= mul_result;
        TickInvIm + FpMulLatency: inverse.im <= mul_result ^ SignBit;
        default: ;
      endcase
      if (32'(diag_done_tick) < MaxCoefs) begin
        reg_diag[diag_done_tick[CoefIdxW-1:0]] <= add_result;
      end
    end
  end

`ifndef SYNTHESIS
  a_mul_taken_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      running_q && !cancel && (32'(tick_q) == TickThr + FpMulLatency ||
      32'(tick_q) == TickInvIm + FpMulLatency) |-> mul_out_valid);

  a_add_taken_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      running_q && 32'(tick_q) == TickPower + FpAddLatency |-> add_out_valid);

  a_start_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !running_q || cancel);
`endif

endmodule
