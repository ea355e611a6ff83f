// DC removal of one feedback rail, two samples per clock
module mtp_obs_dc
  import mtp_pkg::*;
#(
    localparam int unsigned ShiftW = 4
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic signed [FeedbackW-1:0] x0,
    input  logic signed [FeedbackW-1:0] x1,
    input  logic        [   ShiftW-1:0] shift,
    input  logic                        update,
    input  logic                        clear,
    output logic signed [FeedbackW-1:0] y0,
    output logic signed [FeedbackW-1:0] y1
);

  localparam int unsigned StateW = 31;
  localparam int unsigned FracW = 16;
  localparam int unsigned DiffW = FeedbackW + 2;
  localparam logic signed [DiffW-1:0] MaxCode = DiffW'(2 ** (FeedbackW - 1) - 1);
  localparam logic signed [DiffW-1:0] MinCode = -DiffW'(2 ** (FeedbackW - 1));

  logic signed [StateW-1:0] input_shifted;
  logic signed [StateW-1:0] input_shifted_q;
  logic signed [FeedbackW-1:0] x0_q;
  logic signed [FeedbackW-1:0] x1_q;
  logic [ShiftW-1:0] shift_q;
  logic update_q;
  logic clear_q;
  logic signed [StateW-1:0] state_q;
  logic signed [StateW-1:0] state_next;
  logic signed [DiffW-1:0] estimate;

  function automatic logic signed [FeedbackW-1:0] sat_code(logic signed [DiffW-1:0] value);
    if (value > MaxCode) begin
      return $signed(MaxCode[FeedbackW-1:0]);
    end else if (value < MinCode) begin
      return $signed(MinCode[FeedbackW-1:0]);
    end
    return $signed(value[FeedbackW-1:0]);
  endfunction

  // Scaled pair sum
  assign input_shifted = ((StateW'(x0) + StateW'(x1)) <<< (FracW - 1)) >>> shift;

  always_ff @(posedge clk) begin
    input_shifted_q <= input_shifted;
    x0_q <= x0;
    x1_q <= x1;
    shift_q <= shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_q <= 1'b0;
      clear_q  <= 1'b0;
    end else begin
      update_q <= update;
      clear_q  <= clear;
    end
  end

  // The loop is a barrel shift and one three-input add, which synthesis builds as one carry-save
  // level ahead of a 31-bit adder. The input term is shifted a stage earlier to keep it short.
  always_comb begin
    state_next = state_q;
    if (clear_q || shift_q == '0) begin
      state_next = '0;
    end else if (update_q) begin
      state_next = state_q - (state_q >>> shift_q) + input_shifted_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else begin
      state_q <= state_next;
    end
  end

  // Outputs
  assign estimate = DiffW'(state_q >>> FracW);

  always_ff @(posedge clk) begin
    if (shift_q == '0) begin
      y0 <= x0_q;
      y1 <= x1_q;
    end else begin
      y0 <= sat_code(DiffW'(x0_q) - estimate);
      y1 <= sat_code(DiffW'(x1_q) - estimate);
    end
  end

endmodule
