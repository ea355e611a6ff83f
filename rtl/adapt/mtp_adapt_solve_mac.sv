// Complex multiply-subtract lane of the solver, acc - x * p. Four multipliers
// and two adders form the product, and two more adders subtract it from the
// accumulator, which the caller reads at the row tag of sum_row. A row tag
// travels with every operation.
module mtp_adapt_solve_mac
  import mtp_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic     [CoefIdxW-1:0] in_row,
    input  mtp_cfp_t                x,
    input  mtp_cfp_t                p,
    output logic                    sum_valid,
    output logic     [CoefIdxW-1:0] sum_row,
    input  mtp_cfp_t                acc,
    output logic                    out_valid,
    output logic     [CoefIdxW-1:0] out_row,
    output mtp_cfp_t                result
);

  localparam int unsigned Products = 4;

  // Products xr pr, xi pi, xr pi, xi pr
  mtp_fp_t mul_a[Products];
  mtp_fp_t mul_b[Products];
  mtp_fp_t mul_result[Products];
  logic [Products-1:0] mul_valid;

  assign mul_a[0] = x.re;
  assign mul_b[0] = p.re;
  assign mul_a[1] = x.im;
  assign mul_b[1] = p.im;
  assign mul_a[2] = x.re;
  assign mul_b[2] = p.im;
  assign mul_a[3] = x.im;
  assign mul_b[3] = p.re;

  for (genvar m = 0; m < Products; m++) begin : g_mul
    mtp_fp_mul u_mul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .a        (mul_a[m]),
        .b        (mul_b[m]),
        .out_valid(mul_valid[m]),
        .result   (mul_result[m])
    );
  end

  // Product sum
  logic [1:0] sum_valids;
  mtp_cfp_t sum;

  mtp_fp_add u_sum_re (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_valid[0]),
      .a        (mul_result[0]),
      .b        (mul_result[1]),
      .sub      (1'b1),
      .out_valid(sum_valids[0]),
      .result   (sum.re)
  );

  mtp_fp_add u_sum_im (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_valid[2]),
      .a        (mul_result[2]),
      .b        (mul_result[3]),
      .sub      (1'b0),
      .out_valid(sum_valids[1]),
      .result   (sum.im)
  );

  assign sum_valid = sum_valids[0];

  // Accumulate
  logic [1:0] acc_valids;

  mtp_fp_add u_acc_re (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_valids[0]),
      .a        (acc.re),
      .b        (sum.re),
      .sub      (1'b1),
      .out_valid(acc_valids[0]),
      .result   (result.re)
  );

  mtp_fp_add u_acc_im (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_valids[1]),
      .a        (acc.im),
      .b        (sum.im),
      .sub      (1'b1),
      .out_valid(acc_valids[1]),
      .result   (result.im)
  );

  assign out_valid = acc_valids[0];

  // Row tags
  localparam int unsigned SumDelay = FpMulLatency + FpAddLatency;
  localparam int unsigned OutDelay = SumDelay + FpAddLatency;

  logic [CoefIdxW-1:0] row_q[OutDelay];

  always_ff @(posedge clk) begin
    row_q[0] <= in_row;
    for (int s = 1; s < OutDelay; s++) begin
      row_q[s] <= row_q[s-1];
    end
  end

  assign sum_row = row_q[SumDelay-1];
  assign out_row = row_q[OutDelay-1];

`ifndef SYNTHESIS
  logic [OutDelay-1:0] busy_q;
  logic hazard;

  // Rows with an update in the accumulate adders, for the hazard check only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= {busy_q[OutDelay-2:0], in_valid};
    end
  end

  always_comb begin
    hazard = 1'b0;
    for (int s = SumDelay; s < OutDelay; s++) begin
      if (busy_q[s] && row_q[s] == sum_row) begin
        hazard = 1'b1;
      end
    end
  end

  // The caller must space the updates of one row by more than the adder latency
  a_no_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n) sum_valid |-> !hazard);

  a_lanes_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) mul_valid == '0 || mul_valid == '1);

  a_parts_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_valids[0] == sum_valids[1] && acc_valids[0] == acc_valids[1]);
`endif

endmodule
