// One actuator branch: two LUT banks of 64 complex gains in flops and the
// interpolation and complex multiply for both sample lanes. Each bank is split
// into even and odd entries, so one read of each gives L[idx] and L[idx+1] for
// one lane. The bank bit read with each lane travels with its term, so the sum
// can check that a pair never mixes banks.
module mtp_dpd_branch
  import mtp_pkg::*;
  import mtp_dpd_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        wr_en,
    input  logic                        wr_bank,
    input  logic          [LutIdxW-1:0] wr_entry,
    input  mtp_iq_t                     wr_gain,
    input  mtp_dpd_env_t                env      [2],
    input  logic                        bank,
    input  mtp_iq_t                     sample   [2],
    output mtp_dpd_term_t               term     [2],
    output logic          [        1:0] term_bank
);

  localparam int unsigned Lanes = 2;
  localparam int unsigned Banks = 2;
  localparam int unsigned HalfEntries = LutEntries / 2;
  localparam int unsigned HalfW = LutIdxW - 1;
  localparam int unsigned DiffW = SampleW + 1;
  localparam int unsigned GainSumW = SampleW + FracW;
  localparam int unsigned ProductW = 2 * SampleW;
  localparam int unsigned CrossW = ProductW + 1;
  localparam int unsigned TermShift = 10;
  localparam logic [FracW-1:0] InterpBias = FracW'(1 << (FracW - 1));
  localparam logic signed [CrossW-1:0] TermBias = CrossW'(1 << (TermShift - 1));
  localparam int unsigned BankCarry = BranchDepth - BranchBankLead;

  // LUT storage
  mtp_iq_t even_q[Banks][HalfEntries];
  mtp_iq_t odd_q [Banks][HalfEntries];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      if (wr_entry[0]) begin
        odd_q[wr_bank][wr_entry[LutIdxW-1:1]] <= wr_gain;
      end else begin
        even_q[wr_bank][wr_entry[LutIdxW-1:1]] <= wr_gain;
      end
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    logic [HalfW-1:0] even_addr_q;
    logic [HalfW-1:0] odd_addr_q;
    logic odd_first_q;
    logic last_q;
    logic [FracW-1:0] frac1_q;

    mtp_iq_t even_entry;
    mtp_iq_t odd_entry;
    mtp_iq_t low_q;
    mtp_iq_t high_q;
    logic [FracW-1:0] frac2_q;

    logic signed [DiffW-1:0] diff_i_q;
    logic signed [DiffW-1:0] diff_q_q;
    mtp_iq_t low3_q;
    logic [FracW-1:0] frac3_q;

    logic signed [GainSumW-1:0] scaled_i_q;
    logic signed [GainSumW-1:0] scaled_q_q;
    mtp_iq_t low4_q;

    // The low bits of the rounded sums are dropped by the shift.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [GainSumW-1:0] gain_sum_i;
    logic signed [GainSumW-1:0] gain_sum_q;
    /* verilator lint_on UNUSEDSIGNAL */
    mtp_iq_t gain_q;
    mtp_iq_t sample_q;

    logic signed [ProductW-1:0] prod_ii_q;
    logic signed [ProductW-1:0] prod_qq_q;
    logic signed [ProductW-1:0] prod_iq_q;
    logic signed [ProductW-1:0] prod_qi_q;

    logic signed [CrossW-1:0] real_q;
    logic signed [CrossW-1:0] imag_q;
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [CrossW-1:0] real_rounded;
    logic signed [CrossW-1:0] imag_rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    mtp_dpd_term_t term_q;

    logic [BankCarry-1:0] bank_q;

    // Read addresses, even entry (idx+1)/2 and odd entry idx/2
    always_ff @(posedge clk) begin
      even_addr_q <= env[l].idx[LutIdxW-1:1] + HalfW'(env[l].idx[0]);
      odd_addr_q <= env[l].idx[LutIdxW-1:1];
      odd_first_q <= env[l].idx[0];
      last_q <= &env[l].idx;
      frac1_q <= env[l].frac;
    end

    // Read both halves. At idx = 63 the upper entry is L[63] itself.
    assign even_entry = even_q[bank][even_addr_q];
    assign odd_entry  = odd_q[bank][odd_addr_q];

    always_ff @(posedge clk) begin
      low_q   <= odd_first_q ? odd_entry : even_entry;
      high_q  <= (odd_first_q && !last_q) ? even_entry : odd_entry;
      frac2_q <= frac1_q;
    end

    // Entry difference
    always_ff @(posedge clk) begin
      diff_i_q <= DiffW'(high_q.i) - DiffW'(low_q.i);
      diff_q_q <= DiffW'(high_q.q) - DiffW'(low_q.q);
      low3_q   <= low_q;
      frac3_q  <= frac2_q;
    end

    // Difference times fraction
    always_ff @(posedge clk) begin
      scaled_i_q <= diff_i_q * $signed({1'b0, frac3_q});
      scaled_q_q <= diff_q_q * $signed({1'b0, frac3_q});
      low4_q <= low3_q;
    end

    // The rounding bias sits in the low bits of L[idx] << 9, so one add gives
    // the gain. The gain lies between L[idx] and L[idx+1], so the scaled
    // difference and the sum are kept only modulo 2^25.
    assign gain_sum_i = scaled_i_q + $signed({low4_q.i, InterpBias});
    assign gain_sum_q = scaled_q_q + $signed({low4_q.q, InterpBias});

    always_ff @(posedge clk) begin
      gain_q.i <= $signed(gain_sum_i[FracW+SampleW-1:FracW]);
      gain_q.q <= $signed(gain_sum_q[FracW+SampleW-1:FracW]);
      sample_q <= sample[l];
    end

    // Complex multiply
    always_ff @(posedge clk) begin
      prod_ii_q <= sample_q.i * gain_q.i;
      prod_qq_q <= sample_q.q * gain_q.q;
      prod_iq_q <= sample_q.i * gain_q.q;
      prod_qi_q <= sample_q.q * gain_q.i;
    end

    always_ff @(posedge clk) begin
      real_q <= CrossW'(prod_ii_q) - CrossW'(prod_qq_q);
      imag_q <= CrossW'(prod_iq_q) + CrossW'(prod_qi_q);
    end

    // Round by 10 bits
    assign real_rounded = real_q + TermBias;
    assign imag_rounded = imag_q + TermBias;

    always_ff @(posedge clk) begin
      term_q.i <= $signed(real_rounded[TermShift+TermW-1:TermShift]);
      term_q.q <= $signed(imag_rounded[TermShift+TermW-1:TermShift]);
    end

    // Bank carried with the lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_q <= '0;
      end else begin
        bank_q <= {bank_q[BankCarry-2:0], bank};
      end
    end

    assign term[l] = term_q;
    assign term_bank[l] = bank_q[BankCarry-1];
  end

endmodule
