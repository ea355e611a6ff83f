// One rail of the polyphase interpolator: products and a pipelined adder tree
module mtp_duc_fir
  import mtp_pkg::*;
#(
    parameter int unsigned Taps = 18,
    parameter int unsigned AccW = 32
) (
    input  logic                   clk,
    input  logic signed [    15:0] coef[Taps],
    input  mtp_rail_t              taps[Taps],
    output logic signed [AccW-1:0] sum
);

  localparam int unsigned Levels = $clog2(Taps);
  localparam int unsigned ProductShift = 2;

  typedef logic signed [AccW-1:0] acc_t;

  acc_t product_q[Taps];

  // Products
  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < Taps; j++) begin
      product_q[j] <= (coef[j] * taps[j]) >>> ProductShift;
    end
  end

  // Adder tree, one add per level
  for (genvar level = 1; level <= Levels; level++) begin : g_level
    localparam int unsigned Inputs = (Taps + (1 << (level - 1)) - 1) >> (level - 1);
    localparam int unsigned Outputs = (Inputs + 1) / 2;

    acc_t operand[ Inputs];
    acc_t sum_q  [Outputs];

    if (level == 1) begin : g_products
      assign operand = product_q;
    end else begin : g_partials
      assign operand = g_level[level-1].sum_q;
    end

    always_ff @(posedge clk) begin
      for (int unsigned i = 0; i < Outputs; i++) begin
        if (2 * i + 1 < Inputs) begin
          sum_q[i] <= operand[2*i] + operand[2*i+1];
        end else begin
          sum_q[i] <= operand[2*i];
        end
      end
    end
  end

  assign sum = g_level[Levels].sum_q[0];

endmodule
