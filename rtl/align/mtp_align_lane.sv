// One complex correlator lane. It accumulates a * conj(b) over the enabled
// cycles of a pass in 48 bits, and in a fine pass also the energy |b|^2 of the
// interpolated reference in 42 bits. Each accumulator is split into two halves
// with the carry of the low half added to the high half one cycle later, so
// the sums are complete one cycle after their last term has been added.
module mtp_align_lane
  import mtp_pkg::*;
  import mtp_align_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      enable,
    input  logic                      energy_enable,
    input  mtp_iq_t                   a,
    input  mtp_iq_t                   b,
    output logic signed [   AccW-1:0] acc_re,
    output logic signed [   AccW-1:0] acc_im,
    output logic        [EnergyW-1:0] energy
);

  localparam int unsigned ProductW = 2 * SampleW;
  localparam int unsigned TermW = ProductW + 1;
  localparam int unsigned HalfW = AccW / 2;
  localparam int unsigned TermHighW = TermW - HalfW;
  localparam int unsigned SquareW = ProductW - 1;
  localparam int unsigned EnergyHalfW = EnergyW / 2;

  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [TermW-1:0] term_t;
  typedef logic [SquareW-1:0] square_t;
  typedef logic [ProductW-1:0] energy_term_t;

  // Square of a rail as a folded array, a third smaller than a multiplier with
  // both operands equal. A negative x is squared through its one's complement
  // c as c^2 + 2c + 1, and c^2 only needs the partial products of bit pairs.
  function automatic square_t square(input mtp_rail_t x);
    logic [SampleW-2:0] c;
    square_t sum;
    c   = (SampleW - 1)'(x ^ {SampleW{x[SampleW-1]}});
    sum = x[SampleW-1] ? square_t'({c, 1'b1}) : '0;
    for (int i = 0; i < SampleW - 1; i++) begin
      sum = sum + (c[i] ? ((square_t'(c) >> (i + 1)) << (2 * i + 2)) | (square_t'(1) << (2 * i)) : '0);
    end
    return sum;
  endfunction

  logic enable_q;
  logic product_valid_q;
  logic term_valid_q;
  mtp_iq_t a_q;
  mtp_iq_t b_q;
  product_t ii_q;
  product_t qq_q;
  product_t qi_q;
  product_t iq_q;
  term_t re_q;
  term_t im_q;
  square_t ii_square_q;
  square_t qq_square_q;
  energy_term_t energy_term_q;

  // Operands
  always_ff @(posedge clk) begin
    a_q <= a;
    b_q <= b;
  end

  // Products
  always_ff @(posedge clk) begin
    ii_q <= a_q.i * b_q.i;
    qq_q <= a_q.q * b_q.q;
    qi_q <= a_q.q * b_q.i;
    iq_q <= a_q.i * b_q.q;
    ii_square_q <= square(b_q.i);
    qq_square_q <= square(b_q.q);
  end

  // a * conj(b) and |b|^2
  always_ff @(posedge clk) begin
    re_q <= TermW'(ii_q) + TermW'(qq_q);
    im_q <= TermW'(qi_q) - TermW'(iq_q);
    energy_term_q <= energy_term_t'(ii_square_q) + energy_term_t'(qq_square_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      product_valid_q <= 1'b0;
      term_valid_q <= 1'b0;
    end else begin
      enable_q <= enable;
      product_valid_q <= enable_q;
      term_valid_q <= product_valid_q;
    end
  end

  // Split accumulators of both rails
  for (genvar r = 0; r < 2; r++) begin : g_rail
    term_t term;
    logic [HalfW:0] low_q;
    logic [HalfW-1:0] high_q;
    logic [HalfW-1:0] add_low;
    logic [HalfW-1:0] add_high;

    assign term = (r == 0) ? re_q : im_q;
    assign add_low = term_valid_q ? term[HalfW-1:0] : '0;
    assign add_high = term_valid_q ? HalfW'($signed(term[TermW-1:HalfW])) : '0;

    always_ff @(posedge clk) begin
      if (clear) begin
        low_q  <= '0;
        high_q <= '0;
      end else begin
        low_q  <= {1'b0, low_q[HalfW-1:0]} + {1'b0, add_low};
        high_q <= high_q + add_high + HalfW'(low_q[HalfW]);
      end
    end

    if (r == 0) begin : g_re
      assign acc_re = {high_q, low_q[HalfW-1:0]};
    end else begin : g_im
      assign acc_im = {high_q, low_q[HalfW-1:0]};
    end
  end

  // Split energy accumulator, only in fine passes
  logic [EnergyHalfW:0] energy_low_q;
  logic [EnergyHalfW-1:0] energy_high_q;
  logic energy_add;

  assign energy_add = term_valid_q && energy_enable;

  always_ff @(posedge clk) begin
    if (clear) begin
      energy_low_q  <= '0;
      energy_high_q <= '0;
    end else begin
      energy_low_q <= {1'b0, energy_low_q[EnergyHalfW-1:0]}
          + (energy_add ? (EnergyHalfW + 1)'(energy_term_q[EnergyHalfW-1:0]) : '0);
      energy_high_q <= energy_high_q
          + (energy_add ? EnergyHalfW'(energy_term_q[ProductW-1:EnergyHalfW]) : '0)
          + EnergyHalfW'(energy_low_q[EnergyHalfW]);
    end
  end

  assign energy = {energy_high_q, energy_low_q[EnergyHalfW-1:0]};

  // Width check
  if (TermHighW > HalfW) begin : g_bad_width
    $error("mtp_align_lane: term too wide for the split accumulator");
  end

`ifndef SYNTHESIS
  a_no_clear_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> !enable_q && !product_valid_q && !term_valid_q);

  // A fine pass of 1,024 terms of at most 2^31 leaves the top bit clear.
  a_energy_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      energy_add |-> !energy_high_q[EnergyHalfW-1]);
`endif

endmodule
