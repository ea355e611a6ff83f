// Carrier NCO: 32-bit phase accumulator and interpolated quarter-wave tables
module mtp_duc_nco
  import mtp_pkg::*;
  import mtp_coef_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               run,
    input  logic               restart,
    input  logic    [NcoW-1:0] start,
    input  logic    [NcoW-1:0] step,
    output mtp_iq_t            phasor
);

  localparam int unsigned PointW = 18;
  localparam int unsigned AddrW = 8;
  localparam int unsigned FracW = 8;
  localparam int unsigned TableW = 17;
  localparam int unsigned SlopeProductW = FracW + 1 + TableW;
  localparam int unsigned SlopeShift = 15;
  localparam int unsigned CorrectionW = 10;
  localparam int unsigned Stages = 4;

  typedef logic signed [TableW-1:0] table_t;
  typedef logic signed [SlopeProductW-1:0] slope_product_t;
  typedef logic signed [CorrectionW-1:0] correction_t;

  logic           [  NcoW-1:0] phase_q;
  logic           [PointW-1:0] point;
  logic           [       1:0] quadrant_q     [  Stages];
  logic           [ FracW-1:0] frac_q;
  table_t                      sine_q         [Stages-1];
  table_t                      cosine_q       [Stages-1];
  table_t                      slope_cos_q;
  table_t                      slope_sin_q;
  slope_product_t              rise_product_q;
  slope_product_t              fall_product_q;
  correction_t                 rise_q;
  correction_t                 fall_q;
  table_t                      rising;
  mtp_rail_t                   sine_first_q;
  mtp_rail_t                   cosine_first_q;

  // Phase accumulator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (restart) begin
      phase_q <= start;
    end else if (run) begin
      phase_q <= phase_q + step;
    end
  end

  assign point = phase_q[NcoW-1-:PointW];

  // Quarter-wave lookup
  always_ff @(posedge clk) begin
    quadrant_q[0] <= point[PointW-1-:2];
    frac_q <= point[FracW-1:0];
    sine_q[0] <= NcoSine[point[FracW+:AddrW]];
    cosine_q[0] <= NcoCosine[point[FracW+:AddrW]];
    slope_cos_q <= NcoSlopeCos[point[FracW+:AddrW]];
    slope_sin_q <= NcoSlopeSin[point[FracW+:AddrW]];
  end

  // Fine correction products
  always_ff @(posedge clk) begin
    rise_product_q <= slope_product_t'($signed({1'b0, frac_q})) * slope_product_t'(slope_cos_q);
    fall_product_q <= slope_product_t'($signed({1'b0, frac_q})) * slope_product_t'(slope_sin_q);
  end

  // Rounded corrections
  always_ff @(posedge clk) begin
    rise_q <= correction_t'((rise_product_q + (slope_product_t'(1) <<< (SlopeShift - 1))) >>> SlopeShift);
    fall_q <= correction_t'((fall_product_q + (slope_product_t'(1) <<< (SlopeShift - 1))) >>> SlopeShift);
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 1; i < Stages; i++) begin
      quadrant_q[i] <= quadrant_q[i-1];
    end
    for (int unsigned i = 1; i < Stages - 1; i++) begin
      sine_q[i]   <= sine_q[i-1];
      cosine_q[i] <= cosine_q[i-1];
    end
  end

  // First quadrant
  assign rising = sine_q[2] + table_t'(rise_q);

  always_ff @(posedge clk) begin
    sine_first_q   <= (rising > table_t'(32767)) ? 16'sd32767 : mtp_rail_t'(rising);
    cosine_first_q <= mtp_rail_t'(cosine_q[2] - table_t'(fall_q));
  end

  // Quadrant mapping
  always_ff @(posedge clk) begin
    case (quadrant_q[Stages-1])
      2'd0: begin
        phasor.i <= cosine_first_q;
        phasor.q <= sine_first_q;
      end
      2'd1: begin
        phasor.i <= -sine_first_q;
        phasor.q <= cosine_first_q;
      end
      2'd2: begin
        phasor.i <= -cosine_first_q;
        phasor.q <= -sine_first_q;
      end
      default: begin
        phasor.i <= sine_first_q;
        phasor.q <= -cosine_first_q;
      end
    endcase
  end

endmodule
