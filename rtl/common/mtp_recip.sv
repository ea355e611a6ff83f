// Reciprocal floor(2^31 / d) of one 16-bit divisor per clock, all ones for d = 0.
// Stage 1 registers d and 3d. Stages 2 to 17 run restoring radix-4 division of
// the constant 2^31, subtracting d, 2d and 3d from the shifted remainder in
// parallel and keeping the largest multiple that fits. With d = 0 every trial
// fits, which yields all ones without a special case.
module mtp_recip (
    input  logic        clk,
    input  logic [15:0] d,
    output logic [31:0] q
);

  localparam int unsigned DivW = 16;
  localparam int unsigned QuotW = 32;
  localparam int unsigned DivStages = QuotW / 2;
  localparam int unsigned MultW = DivW + 2;
  localparam int unsigned TrialW = MultW + 1;

  // Divisor and its triple
  logic [DivW-1:0] div_q[DivStages+1];
  logic [MultW-1:0] div3_q[DivStages+1];
  logic [DivW-1:0] rem[DivStages+1];
  logic [QuotW-1:0] quot[DivStages+1];

  always_ff @(posedge clk) begin
    div_q[0]  <= d;
    div3_q[0] <= MultW'(d) + MultW'({d, 1'b0});
  end

  assign rem[0]  = '0;
  assign quot[0] = '0;

  // Division stages
  for (genvar s = 0; s < DivStages; s++) begin : g_div
    // Two bits of the dividend 2^31 per stage, most significant first
    localparam logic [1:0] DividendBits = (s == 0) ? 2'b10 : 2'b00;

    logic [TrialW-1:0] partial;
    logic [TrialW-1:0] trial1;
    logic [TrialW-1:0] trial2;
    logic [TrialW-1:0] trial3;
    logic [1:0] digit;
    logic [DivW-1:0] rem_next;
    logic [DivW-1:0] rem_q;
    logic [QuotW-1:0] quot_q;

    assign partial = TrialW'({rem[s], DividendBits});
    assign trial1  = partial - TrialW'(div_q[s]);
    assign trial2  = partial - TrialW'({div_q[s], 1'b0});
    assign trial3  = partial - TrialW'(div3_q[s]);

    // With d = 0 the remainder wraps, which is harmless because every trial still fits.
    always_comb begin
      if (!trial3[TrialW-1]) begin
        digit = 2'd3;
        rem_next = DivW'(trial3);
      end else if (!trial2[TrialW-1]) begin
        digit = 2'd2;
        rem_next = DivW'(trial2);
      end else if (!trial1[TrialW-1]) begin
        digit = 2'd1;
        rem_next = DivW'(trial1);
      end else begin
        digit = 2'd0;
        rem_next = DivW'(partial);
      end
    end

    always_ff @(posedge clk) begin
      div_q[s+1] <= div_q[s];
      div3_q[s+1] <= div3_q[s];
      rem_q <= rem_next;
      quot_q <= {quot[s][QuotW-3:0], digit};
    end

    assign rem[s+1]  = rem_q;
    assign quot[s+1] = quot_q;
  end

  assign q = quot[DivStages];

endmodule
