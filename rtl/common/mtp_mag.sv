// Integer magnitude floor(sqrt(I^2 + Q^2)) of one sample per clock.
// Stage 1 squares I and Q, stage 2 adds the squares, and stages 3 to 10 take
// the square root digit by digit in radix 4, two root bits per stage. Each
// root stage forms its three trial subtractions in parallel from shifted
// registers, so no stage chains two carry-propagate adds.
module mtp_mag (
    input  logic                    clk,
    input  mtp_pkg::mtp_iq_t        sample,
    output logic             [15:0] mag
);

  localparam int unsigned SquareW = 31;
  localparam int unsigned SumW = 32;
  localparam int unsigned RootW = 16;
  localparam int unsigned RootStages = RootW / 2;
  localparam int unsigned RemW = 18;
  localparam int unsigned TrialW = RemW + 5;
  localparam int unsigned Root3W = RootW + 3;

  // Squares
  logic [SquareW-1:0] square_i_q;
  logic [SquareW-1:0] square_q_q;

  always_ff @(posedge clk) begin
    square_i_q <= SquareW'(32'(sample.i * sample.i));
    square_q_q <= SquareW'(32'(sample.q * sample.q));
  end

  // Sum of squares
  logic [SumW-1:0] sum_q;

  always_ff @(posedge clk) begin
    sum_q <= SumW'(square_i_q) + SumW'(square_q_q);
  end

  // Root stages
  // Stage s holds the partial root r, 3r + 1, the remainder and the sum bits
  // not yet consumed, left aligned.
  logic [RootW-1:0] root[RootStages+1];
  logic [Root3W-1:0] root3p1[RootStages+1];
  logic [RemW-1:0] rem[RootStages+1];
  logic [SumW-1:0] bits[RootStages+1];

  assign root[0] = '0;
  assign root3p1[0] = Root3W'(1);
  assign rem[0] = '0;
  assign bits[0] = sum_q;

  for (genvar s = 0; s < RootStages; s++) begin : g_root
    logic [TrialW-1:0] partial;
    logic [TrialW-1:0] trial1;
    logic [TrialW-1:0] trial2;
    logic [TrialW-1:0] trial3;
    logic [1:0] digit;
    logic [RootW-1:0] root_q;
    logic [Root3W-1:0] root3p1_q;
    logic [RemW-1:0] rem_q;
    logic [SumW-1:0] bits_q;
    logic [RemW-1:0] rem_next;
    logic [Root3W-1:0] root3p1_next;

    // Trials 8r+1, 16r+4 and 24r+9 = 8(3r+1)+1
    assign partial = {1'b0, rem[s], bits[s][SumW-1-:4]};
    assign trial1  = partial - TrialW'({root[s], 3'b001});
    assign trial2  = partial - TrialW'({root[s], 4'b0100});
    assign trial3  = partial - TrialW'({root3p1[s], 3'b001});

    always_comb begin
      if (!trial3[TrialW-1]) begin
        digit = 2'd3;
        rem_next = RemW'(trial3);
        root3p1_next = {root3p1[s][Root3W-3:0], 2'b00} + Root3W'(6);
      end else if (!trial2[TrialW-1]) begin
        digit = 2'd2;
        rem_next = RemW'(trial2);
        root3p1_next = {root3p1[s][Root3W-3:0], 2'b00} + Root3W'(3);
      end else if (!trial1[TrialW-1]) begin
        digit = 2'd1;
        rem_next = RemW'(trial1);
        root3p1_next = {root3p1[s][Root3W-3:0], 2'b00};
      end else begin
        digit = 2'd0;
        rem_next = RemW'(partial);
        root3p1_next = {root3p1[s][Root3W-3:0], 2'b00} - Root3W'(3);
      end
    end

    always_ff @(posedge clk) begin
      root_q <= {root[s][RootW-3:0], digit};
      root3p1_q <= root3p1_next;
      rem_q <= rem_next;
      bits_q <= bits[s] << 4;
    end

    assign root[s+1] = root_q;
    assign root3p1[s+1] = root3p1_q;
    assign rem[s+1] = rem_q;
    assign bits[s+1] = bits_q;
  end

  assign mag = root[RootStages];

endmodule
