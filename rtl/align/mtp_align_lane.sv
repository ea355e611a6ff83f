// One complex correlator lane. It accumulates a * conj(b) over the enabled
// cycles of a pass in 48 bits. The accumulator is split into two 24-bit halves
// with the carry of the low half added to the high half one cycle later, so
// the sum is complete one cycle after its last term has been added.
module mtp_align_lane
  import mtp_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic                   enable,
    input  mtp_iq_t                a,
    input  mtp_iq_t                b,
    output logic signed [AccW-1:0] acc_re,
    output logic signed [AccW-1:0] acc_im
);

  localparam int unsigned ProductW = 2 * SampleW;
  localparam int unsigned TermW = ProductW + 1;
  localparam int unsigned HalfW = AccW / 2;
  localparam int unsigned TermHighW = TermW - HalfW;

  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [TermW-1:0] term_t;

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
  end

  // a * conj(b)
  always_ff @(posedge clk) begin
    re_q <= TermW'(ii_q) + TermW'(qq_q);
    im_q <= TermW'(qi_q) - TermW'(iq_q);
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

  // Width check
  if (TermHighW > HalfW) begin : g_bad_width
    $error("mtp_align_lane: term too wide for the split accumulator");
  end

`ifndef SYNTHESIS
  a_no_clear_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> !enable_q && !product_valid_q && !term_valid_q);
`endif

endmodule
