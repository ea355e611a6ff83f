// Layout top for the solver's setup and one of its two triangle stores, beside the Gram normalizer
module mtp_pnr_solve_parts
  import mtp_pkg::*;
#(
    localparam int unsigned TriDepth = 384,
    localparam int unsigned TriAddrW = $clog2(TriDepth),
    localparam int unsigned GramEntries = MaxCoefs * (MaxCoefs + 1) / 2 + 2 * MaxCoefs,
    localparam int unsigned GramSlots = (GramEntries + GramLanes - 1) / GramLanes,
    localparam int unsigned GramSlotW = $clog2(GramSlots + 1),
    localparam int unsigned GramLaneW = $clog2(GramLanes),
    localparam int unsigned GramEntryW = $clog2(GramEntries + 1),
    localparam int unsigned GramSrcW = $clog2(MaxCoefs + 2),
    localparam int unsigned ExponentW = $clog2(AccW)
) (
    input logic clk,
    input logic rst_n,

    // Setup
    input  logic                    setup_start,
    input  logic                    setup_cancel,
    input  mtp_fp_t                 setup_amax,
    input  mtp_fp_t                 setup_threshold,
    input  mtp_fp_t                 setup_lambda,
    input  mtp_cfp_t                setup_gain,
    input  mtp_fp_t  [MaxCoefs-1:0] setup_diag,
    output logic                    setup_rsqrt_valid,
    output mtp_fp_t                 setup_rsqrt_in,
    input  mtp_fp_t                 setup_rsqrt_result,
    output logic                    setup_done,
    output mtp_fp_t                 setup_thr,
    output mtp_cfp_t                setup_inverse,
    output mtp_fp_t  [MaxCoefs-1:0] setup_reg_diag,

    // Triangle store
    input  logic                    mem_wr_en,
    input  logic     [TriAddrW-1:0] mem_wr_addr,
    input  mtp_cfp_t                mem_wr_data,
    input  logic                    mem_rd_en,
    input  logic     [TriAddrW-1:0] mem_rd_addr,
    output mtp_cfp_t                mem_rd_data,

    // Normalizer
    input  logic                         norm_start,
    input  logic        [GramEntryW-1:0] norm_entries,
    input  logic                         norm_flush,
    output logic                         norm_busy,
    output logic        [ ExponentW-1:0] norm_exponent,
    output logic                         norm_rd_valid,
    output logic        [ GramLaneW-1:0] norm_rd_lane,
    output logic        [ GramSlotW-1:0] norm_rd_slot,
    input  logic signed [      AccW-1:0] norm_rd_re,
    input  logic signed [      AccW-1:0] norm_rd_im,
    input  logic        [  GramSrcW-1:0] norm_rd_row,
    input  logic        [  GramSrcW-1:0] norm_rd_col,
    output logic                         norm_ld_valid,
    output logic        [           1:0] norm_ld_kind,
    output logic        [  CoefIdxW-1:0] norm_ld_row,
    output logic        [  CoefIdxW-1:0] norm_ld_col,
    output mtp_cfp_t                     norm_ld_data,
    output logic                         norm_done
);

  mtp_fp_t diag_words[MaxCoefs];
  mtp_fp_t reg_diag_words[MaxCoefs];

  for (genvar k = 0; k < MaxCoefs; k++) begin : g_unpack
    assign diag_words[k] = setup_diag[k];
    assign setup_reg_diag[k] = reg_diag_words[k];
  end

  mtp_adapt_solve_setup u_setup (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (setup_start),
      .cancel      (setup_cancel),
      .amax        (setup_amax),
      .threshold   (setup_threshold),
      .lambda      (setup_lambda),
      .gain        (setup_gain),
      .diag        (diag_words),
      .rsqrt_valid (setup_rsqrt_valid),
      .rsqrt_in    (setup_rsqrt_in),
      .rsqrt_result(setup_rsqrt_result),
      .done        (setup_done),
      .thr         (setup_thr),
      .inverse     (setup_inverse),
      .reg_diag    (reg_diag_words)
  );

  mtp_adapt_solve_mem #(
      .Width(2 * FpW),
      .Depth(TriDepth)
  ) u_mem (
      .clk    (clk),
      .wr_en  (mem_wr_en),
      .wr_addr(mem_wr_addr),
      .wr_data(mem_wr_data),
      .rd_en  (mem_rd_en),
      .rd_addr(mem_rd_addr),
      .rd_data(mem_rd_data)
  );

  mtp_adapt_norm u_norm (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (norm_start),
      .entries (norm_entries),
      .flush   (norm_flush),
      .busy    (norm_busy),
      .exponent(norm_exponent),
      .rd_valid(norm_rd_valid),
      .rd_lane (norm_rd_lane),
      .rd_slot (norm_rd_slot),
      .rd_re   (norm_rd_re),
      .rd_im   (norm_rd_im),
      .rd_row  (norm_rd_row),
      .rd_col  (norm_rd_col),
      .ld_valid(norm_ld_valid),
      .ld_kind (norm_ld_kind),
      .ld_row  (norm_ld_row),
      .ld_col  (norm_ld_col),
      .ld_data (norm_ld_data),
      .done    (norm_done)
  );

endmodule
