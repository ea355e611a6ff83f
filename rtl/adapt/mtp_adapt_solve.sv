// Cholesky solver of the adaptation engine. A sequencer walks the pivot test
// factorization of A', the regularized factorization, the cross vector and both
// substitutions as passes over the rows of one column, and every row of a pass
// goes to the complex multiply-subtract lane in turn, so the float pipelines stay
// busy. The accumulators live in flops, and the triangles of A' and L in macros.
module mtp_adapt_solve
  import mtp_pkg::*;
#(
    parameter type delta_t = mtp_delta_t,
    parameter type rsp_t   = mtp_solve_result_t
) (
    input  logic                    clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    ld_valid,
    input  logic     [         1:0] ld_kind,
    input  logic     [CoefIdxW-1:0] ld_row,
    input  logic     [CoefIdxW-1:0] ld_col,
    input  mtp_cfp_t                ld_data,
    input  logic                    start,
    input  logic     [  CoefIdxW:0] size,
    input  mtp_fp_t                 pivot_threshold,
    input  mtp_fp_t                 lambda,
    input  mtp_cfp_t                gain,
    // The port name is fixed by the engine's interface, so the C++ word warning is waived.
    /* verilator lint_off SYMRSVDWORD */
    input  logic                    abort,
    /* verilator lint_on SYMRSVDWORD */
    output logic                    delta_valid,
    input  logic                    delta_ready,
    output delta_t                  delta,
    output logic                    done,
    output rsp_t                    result,
    output logic                    busy
);

  localparam int unsigned SizeW = CoefIdxW + 1;
  localparam int unsigned TriDepth = 384;
  localparam int unsigned TriAddrW = $clog2(TriDepth);
  localparam int unsigned WaitW = 6;
  localparam int unsigned PassMin = FpAddLatency + 1;
  localparam int unsigned MacDone = 2 + FpMulLatency + 2 * FpAddLatency;
  localparam int unsigned AbortDrain = FpRsqrtLatency + 4;
  localparam logic [1:0] KindGram = 2'd0;
  localparam logic [1:0] KindU = 2'd1;
  localparam logic [1:0] KindY = 2'd2;
  localparam logic [FpW-1:0] SignBit = 32'h8000_0000;

  typedef enum logic [3:0] {
    StIdle,
    StScan,
    StSetup,
    StInit,
    StPass,
    StWait,
    StPivot,
    StPivotWait,
    StScale,
    StCrossInit,
    StSubScale,
    StSubWait,
    StOut,
    StAbort
  } state_e;

  typedef enum logic [1:0] {
    PhaseFactor,
    PhaseCross,
    PhaseForward,
    PhaseBack
  } phase_e;

  // Start of each column in the triangle stores, built at elaboration
  typedef logic [TriAddrW-1:0] tri_table_t[MaxCoefs];

  function automatic tri_table_t tri_table();
    tri_table_t bases;
    for (int c = 0; c < MaxCoefs; c++) begin
      bases[c] = TriAddrW'((c * (c - 1)) >> 1);
    end
    return bases;
  endfunction

  localparam tri_table_t TriBase = tri_table();

  // Position in the triangle of the entry (r, c) with r < c
  function automatic logic [TriAddrW-1:0] tri_addr(logic [CoefIdxW-1:0] r, logic [CoefIdxW-1:0] c);
    return TriBase[c] + TriAddrW'(r);
  endfunction

  // Slots of a pass, padded so that a row is never updated twice within the adder latency
  function automatic logic [SizeW-1:0] padded(logic [SizeW-1:0] rows);
    return 32'(rows) < PassMin ? SizeW'(PassMin) : rows;
  endfunction

  function automatic mtp_cfp_t conj(mtp_cfp_t z);
    return '{re: z.re, im: z.im ^ SignBit};
  endfunction

  function automatic logic finite(logic [7:0] exponent);
    return exponent != '1;
  endfunction

  // d passes when finite, positive and at least thr; a NaN threshold fails every column
  function automatic logic pivot_pass(mtp_fp_t d, mtp_fp_t thr);
    logic d_ok;
    logic thr_nan;
    logic above;
    d_ok = !d[FpW-1] && finite(d[FpW-2-:8]) && d[FpW-2-:8] != '0;
    thr_nan = !finite(thr[FpW-2-:8]) && thr[22:0] != '0;
    above = thr[FpW-1] || d[FpW-2:0] >= thr[FpW-2:0];
    return d_ok && !thr_nan && above;
  endfunction

  // Control state
  state_e state_q;
  state_e after_wait_q;
  phase_e phase_q;
  logic regular_q;
  logic [WaitW-1:0] wait_q;
  logic [SizeW-1:0] size_q;
  logic [CoefIdxW-1:0] col_q;
  logic [CoefIdxW-1:0] step_q;
  logic [CoefIdxW-1:0] row_q;
  logic [SizeW-1:0] ops_q;
  logic [SizeW-1:0] slots_q;
  logic first_q;
  logic nonfinite_q;
  logic last_row;

  // Data held in flops
  mtp_fp_t diag_q[MaxCoefs];
  mtp_cfp_t u_q[MaxCoefs];
  mtp_cfp_t y_q[MaxCoefs];
  mtp_cfp_t acc_q[MaxCoefs];
  mtp_fp_t scale_q[MaxCoefs];
  mtp_fp_t amax_q;
  mtp_fp_t threshold_q;
  mtp_fp_t lambda_q;
  mtp_cfp_t gain_q;
  mtp_fp_t s_cur_q;
  mtp_cfp_t p_q;

  assign busy = state_q != StIdle;
  assign last_row = 32'(row_q) == 32'(size_q) - 1;


  // Scale path
  logic scale_issue;
  logic [CoefIdxW-1:0] scale_row;
  mtp_fp_t scale_by;
  logic [1:0] scale_valid;
  mtp_cfp_t scale_result;
  logic [CoefIdxW-1:0] scale_row_q[FpMulLatency];
  logic scale_to_l_q[FpMulLatency];
  logic [CoefIdxW-1:0] scale_col_q[FpMulLatency];

  // MAC lane
  logic mac_issue;
  logic op_valid_q;
  logic [CoefIdxW-1:0] op_row_q;
  logic op_first_q;
  logic op_from_ram_q;
  logic op_conj_q;
  logic op_use_inverse_q;
  mtp_cfp_t mac_x;
  mtp_cfp_t mac_p;
  logic mac_sum_valid;
  logic [CoefIdxW-1:0] mac_sum_row;
  logic mac_out_valid;
  logic [CoefIdxW-1:0] mac_out_row;
  mtp_cfp_t mac_result;

  // Triangle stores
  logic a_rd_en;
  logic [TriAddrW-1:0] a_rd_addr;
  logic [2*FpW-1:0] a_rd_data;
  logic l_rd_en;
  logic [TriAddrW-1:0] l_rd_addr;
  logic [2*FpW-1:0] l_rd_data;
  logic init_valid_q;
  logic [CoefIdxW-1:0] init_row_q;

  // Rsqrt, shared by the setup and the pivots
  logic rsqrt_in_valid;
  mtp_fp_t rsqrt_in;
  logic rsqrt_out_valid;
  mtp_fp_t rsqrt_result;

  // Setup results
  logic setup_rsqrt_valid;
  mtp_fp_t setup_rsqrt_in;
  logic setup_done;
  mtp_fp_t thr_q;
  mtp_cfp_t inverse_q;
  mtp_fp_t reg_diag_q[MaxCoefs];

  // Sequencer
  logic scale_finite;
  logic pivot_ok;
  logic accept_start;

  assign accept_start = start && state_q == StIdle;
  assign pivot_ok = pivot_pass(acc_q[col_q].re, thr_q);
  assign scale_finite = finite(scale_result.re[FpW-2-:8]) && finite(scale_result.im[FpW-2-:8]);

  always_comb begin
    mac_issue = state_q == StPass && !abort && ops_q != '0;
    scale_issue = 1'b0;
    scale_row = row_q;
    scale_by = s_cur_q;
    rsqrt_in_valid = 1'b0;
    rsqrt_in = acc_q[col_q].re;
    a_rd_en = state_q == StInit && !abort && row_q != col_q;
    a_rd_addr = tri_addr(col_q, row_q);
    l_rd_en = mac_issue && phase_q != PhaseCross;
    l_rd_addr = phase_q == PhaseBack ? tri_addr(row_q, step_q) : tri_addr(step_q, row_q);
    case (state_q)
      StSetup: begin
        rsqrt_in_valid = setup_rsqrt_valid;
        rsqrt_in = setup_rsqrt_in;
      end
      StPivot: begin
        rsqrt_in_valid = !abort && pivot_ok;
      end
      StScale: begin
        scale_issue = !abort && 32'(row_q) < 32'(size_q);
      end
      StSubScale: begin
        scale_issue = !abort;
        scale_row = step_q;
        scale_by = scale_q[step_q];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      after_wait_q <= StIdle;
      phase_q <= PhaseFactor;
      regular_q <= 1'b0;
      wait_q <= '0;
      size_q <= '0;
      col_q <= '0;
      step_q <= '0;
      row_q <= '0;
      ops_q <= '0;
      slots_q <= '0;
      first_q <= 1'b0;
      nonfinite_q <= 1'b0;
      done <= 1'b0;
      result <= '0;
    end else begin
      done <= 1'b0;
      if (state_q != StIdle && state_q != StAbort && abort) begin
        state_q <= StAbort;
        wait_q  <= WaitW'(AbortDrain);
      end else begin
        case (state_q)
          StIdle: begin
            if (start) begin
              state_q <= StScan;
              phase_q <= PhaseFactor;
              size_q <= size;
              row_q <= '0;
              regular_q <= 1'b0;
              nonfinite_q <= 1'b0;
            end
          end

          StScan: begin
            row_q <= row_q + CoefIdxW'(1);
            if (last_row) begin
              state_q <= StSetup;
            end
          end

          StSetup: begin
            if (setup_done) begin
              state_q <= StInit;
              phase_q <= PhaseFactor;
              col_q   <= '0;
              row_q   <= '0;
            end
          end

          StInit: begin
            row_q <= row_q + CoefIdxW'(1);
            if (last_row) begin
              if (col_q == '0) begin
                state_q <= StWait;
                after_wait_q <= StPivot;
                wait_q <= WaitW'(2);
              end else begin
                state_q <= StPass;
                step_q  <= '0;
                row_q   <= col_q;
                ops_q   <= size_q - SizeW'(col_q);
                slots_q <= padded(size_q - SizeW'(col_q));
                first_q <= 1'b1;
              end
            end
          end

          StPass: begin
            first_q <= 1'b0;
            slots_q <= slots_q - SizeW'(1);
            if (ops_q != '0) begin
              ops_q <= ops_q - SizeW'(1);
              row_q <= phase_q == PhaseBack ? row_q - CoefIdxW'(1) : row_q + CoefIdxW'(1);
            end
            if (slots_q == SizeW'(1)) begin
              if (phase_q == PhaseFactor && 32'(step_q) + 1 < 32'(col_q)) begin
                step_q  <= step_q + CoefIdxW'(1);
                row_q   <= col_q;
                ops_q   <= size_q - SizeW'(col_q);
                slots_q <= padded(size_q - SizeW'(col_q));
                first_q <= 1'b1;
              end else begin
                state_q <= StWait;
                wait_q <= WaitW'(MacDone);
                after_wait_q <= phase_q == PhaseFactor ? StPivot : StSubScale;
                case (phase_q)
                  PhaseCross: begin
                    phase_q <= PhaseForward;
                    step_q  <= '0;
                  end
                  PhaseForward: step_q <= step_q + CoefIdxW'(1);
                  PhaseBack: step_q <= step_q - CoefIdxW'(1);
                  default: ;
                endcase
              end
            end
          end

          StWait: begin
            wait_q <= wait_q - WaitW'(1);
            if (wait_q == '0) begin
              state_q <= after_wait_q;
            end
          end

          StPivot: begin
            if (!pivot_ok) begin
              state_q <= StIdle;
              done <= 1'b1;
              result <= '0;
              result.cause <= CausePivot;
            end else begin
              state_q <= StPivotWait;
            end
          end

          StPivotWait: begin
            if (rsqrt_out_valid) begin
              state_q <= StScale;
              row_q   <= col_q + CoefIdxW'(1);
            end
          end

          StScale: begin
            row_q <= row_q + CoefIdxW'(1);
            if (32'(row_q) + 1 >= 32'(size_q)) begin
              state_q <= StWait;
              wait_q  <= WaitW'(FpMulLatency + 1);
              row_q   <= col_q + CoefIdxW'(1);
              if (32'(col_q) + 1 < 32'(size_q)) begin
                after_wait_q <= StInit;
                col_q <= col_q + CoefIdxW'(1);
              end else if (!regular_q) begin
                row_q <= '0;
                after_wait_q <= StInit;
                regular_q <= 1'b1;
                col_q <= '0;
              end else begin
                after_wait_q <= StCrossInit;
              end
            end
          end

          StCrossInit: begin
            state_q <= StPass;
            phase_q <= PhaseCross;
            row_q   <= '0;
            ops_q   <= size_q;
            slots_q <= padded(size_q);
            first_q <= 1'b0;
          end

          StSubScale: begin
            state_q <= StSubWait;
          end

          StSubWait: begin
            if (scale_valid[0]) begin
              if (phase_q == PhaseForward && 32'(step_q) + 1 < 32'(size_q)) begin
                state_q <= StPass;
                row_q   <= step_q + CoefIdxW'(1);
                ops_q   <= size_q - SizeW'(step_q) - SizeW'(1);
                slots_q <= padded(size_q - SizeW'(step_q) - SizeW'(1));
              end else if (phase_q == PhaseForward) begin
                state_q <= StSubScale;
                phase_q <= PhaseBack;
              end else if (step_q != '0) begin
                state_q <= StPass;
                row_q   <= step_q - CoefIdxW'(1);
                ops_q   <= SizeW'(step_q);
                slots_q <= padded(SizeW'(step_q));
              end else begin
                state_q <= StOut;
                row_q   <= '0;
              end
            end
          end

          StOut: begin
            if (nonfinite_q) begin
              state_q <= StIdle;
              done <= 1'b1;
              result <= '0;
              result.cause <= CausePivot;
            end else if (delta_ready) begin
              row_q <= row_q + CoefIdxW'(1);
              if (last_row) begin
                state_q <= StIdle;
                done <= 1'b1;
                result <= '0;
              end
            end
          end

          StAbort: begin
            wait_q <= wait_q - WaitW'(1);
            if (wait_q == '0) begin
              state_q <= StIdle;
              done <= 1'b1;
              result <= '0;
              result.aborted <= 1'b1;
            end
          end

          default: state_q <= StIdle;
        endcase

        // A delta that is not finite rejects the step before any beat
        if (state_q == StSubWait && phase_q == PhaseBack && scale_valid[0] && !scale_finite) begin
          nonfinite_q <= 1'b1;
        end
      end
    end
  end

  // Loads
  logic a_wr_en;

  assign a_wr_en = ld_valid && !busy && ld_kind == KindGram && ld_row != ld_col;

  always_ff @(posedge clk) begin
    if (ld_valid && !busy) begin
      case (ld_kind)
        KindGram: begin
          if (ld_row == ld_col) begin
            diag_q[ld_row] <= ld_data.re;
          end
        end
        KindU:   u_q[ld_row] <= ld_data;
        KindY:   y_q[ld_row] <= ld_data;
        default: ;
      endcase
    end
  end

  mtp_adapt_solve_mem #(
      .Width(2 * FpW),
      .Depth(TriDepth)
  ) u_gram_mem (
      .clk    (clk),
      .wr_en  (a_wr_en),
      .wr_addr(tri_addr(ld_row, ld_col)),
      .wr_data(ld_data),
      .rd_en  (a_rd_en),
      .rd_addr(a_rd_addr),
      .rd_data(a_rd_data)
  );

  // Request fields and the largest diagonal entry
  always_ff @(posedge clk) begin
    if (accept_start) begin
      threshold_q <= pivot_threshold;
      lambda_q <= lambda;
      gain_q <= gain;
      amax_q <= '0;
    end else if (state_q == StScan) begin
      if (!diag_q[row_q][FpW-1] && diag_q[row_q][FpW-2:0] > amax_q[FpW-2:0]) begin
        amax_q <= diag_q[row_q];
      end
    end
  end

  // Setup
  mtp_adapt_solve_setup u_setup (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (state_q == StScan && last_row && !abort),
      .cancel      (abort),
      .amax        (amax_q),
      .threshold   (threshold_q),
      .lambda      (lambda_q),
      .gain        (gain_q),
      .diag        (diag_q),
      .rsqrt_valid (setup_rsqrt_valid),
      .rsqrt_in    (setup_rsqrt_in),
      .rsqrt_result(rsqrt_result),
      .done        (setup_done),
      .thr         (thr_q),
      .inverse     (inverse_q),
      .reg_diag    (reg_diag_q)
  );

  // Rsqrt
  mtp_fp_rsqrt u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsqrt_in_valid),
      .a        (rsqrt_in),
      .out_valid(rsqrt_out_valid),
      .result   (rsqrt_result)
  );

  always_ff @(posedge clk) begin
    if (state_q == StPivotWait && rsqrt_out_valid) begin
      s_cur_q <= rsqrt_result;
      if (regular_q) begin
        scale_q[col_q] <= rsqrt_result;
      end
    end
  end

  // Column init from the Gram triangle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_valid_q <= 1'b0;
    end else begin
      init_valid_q <= a_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    init_row_q <= row_q;
  end

  // MAC issue, one clock after the read of L
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= mac_issue;
    end
  end

  always_ff @(posedge clk) begin
    op_row_q <= row_q;
    op_first_q <= first_q && phase_q == PhaseFactor;
    op_from_ram_q <= phase_q != PhaseCross;
    op_conj_q <= phase_q == PhaseBack;
    op_use_inverse_q <= phase_q == PhaseCross;
  end

  mtp_adapt_solve_mem #(
      .Width(2 * FpW),
      .Depth(TriDepth)
  ) u_lower_mem (
      .clk    (clk),
      .wr_en  (scale_valid[0] && scale_to_l_q[FpMulLatency-1]),
      .wr_addr(tri_addr(scale_col_q[FpMulLatency-1], scale_row_q[FpMulLatency-1])),
      .wr_data(scale_result),
      .rd_en  (l_rd_en),
      .rd_addr(l_rd_addr),
      .rd_data(l_rd_data)
  );

  always_comb begin
    mac_x = op_from_ram_q ? mtp_cfp_t'(l_rd_data) : y_q[op_row_q];
    if (op_conj_q) begin
      mac_x = conj(mac_x);
    end
    if (op_use_inverse_q) begin
      mac_p = inverse_q;
    end else if (op_first_q) begin
      mac_p = conj(l_rd_data);
    end else begin
      mac_p = p_q;
    end
  end

  mtp_adapt_solve_mac u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_valid_q),
      .in_row   (op_row_q),
      .x        (mac_x),
      .p        (mac_p),
      .sum_valid(mac_sum_valid),
      .sum_row  (mac_sum_row),
      .acc      (acc_q[mac_sum_row]),
      .out_valid(mac_out_valid),
      .out_row  (mac_out_row),
      .result   (mac_result)
  );

  // Scale path, acc * s into L or back into the accumulator
  mtp_fp_mul u_scale_re (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (scale_issue),
      .a        (acc_q[scale_row].re),
      .b        (scale_by),
      .out_valid(scale_valid[0]),
      .result   (scale_result.re)
  );

  mtp_fp_mul u_scale_im (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (scale_issue),
      .a        (acc_q[scale_row].im),
      .b        (scale_by),
      .out_valid(scale_valid[1]),
      .result   (scale_result.im)
  );

  always_ff @(posedge clk) begin
    scale_row_q[0]  <= scale_row;
    scale_to_l_q[0] <= state_q == StScale;
    scale_col_q[0]  <= col_q;
    for (int s = 1; s < FpMulLatency; s++) begin
      scale_row_q[s]  <= scale_row_q[s-1];
      scale_to_l_q[s] <= scale_to_l_q[s-1];
      scale_col_q[s]  <= scale_col_q[s-1];
    end
  end

  // Accumulators and the pass operand
  always_ff @(posedge clk) begin
    if (state_q == StInit && row_q == col_q) begin
      acc_q[col_q] <= '{re: regular_q ? reg_diag_q[col_q] : diag_q[col_q], im: '0};
    end
    if (init_valid_q) begin
      acc_q[init_row_q] <= conj(a_rd_data);
    end
    if (state_q == StCrossInit) begin
      acc_q <= u_q;
    end
    if (mac_out_valid) begin
      acc_q[mac_out_row] <= mac_result;
    end
    if (scale_valid[0] && !scale_to_l_q[FpMulLatency-1]) begin
      acc_q[scale_row_q[FpMulLatency-1]] <= scale_result;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_q && op_first_q) begin
      p_q <= conj(l_rd_data);
    end else if (scale_valid[0] && !scale_to_l_q[FpMulLatency-1]) begin
      p_q <= scale_result;
    end
  end

  // Step output
  always_comb begin
    delta_valid = state_q == StOut && !nonfinite_q;
    delta = '0;
    delta.last = last_row;
    delta.index = row_q;
    delta.value = acc_q[row_q];
  end

`ifndef SYNTHESIS
  // Assertions
  a_load_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ld_valid |-> !busy);

  a_load_upper :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_valid |-> ld_kind != 2'd3 && (ld_kind != KindGram || ld_row <= ld_col));

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_start_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_start |-> size != '0 && 32'(size) <= MaxCoefs);

  a_delta_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      delta_valid && !delta_ready && !abort |=> delta_valid && $stable(
      delta
  ));

  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mac_out_valid && scale_valid[0] && !scale_to_l_q[FpMulLatency-1]));

  a_scale_lanes_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) scale_valid[0] == scale_valid[1]);

  a_sum_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_sum_valid |-> 32'(mac_sum_row) < 32'(size_q));

  a_done_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(busy));
`endif

endmodule
