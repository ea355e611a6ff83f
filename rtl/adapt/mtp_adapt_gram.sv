// Gram accumulation of the adaptation engine. Sixteen complex MAC lanes share
// the M(M+1)/2 + 2M entries, lane l owning the entries g with g mod 16 = l, so
// every term beat is issued as one slot per clock for ceil(entries / 16)
// clocks. Each 48-bit accumulator is split into a low and a high half that are
// added one clock apart, which keeps every carry chain to 24 bits.
module mtp_adapt_gram
  import mtp_pkg::*;
#(
    localparam int unsigned GramEntries = MaxCoefs * (MaxCoefs + 1) / 2 + 2 * MaxCoefs,
    localparam int unsigned GramSlots = (GramEntries + GramLanes - 1) / GramLanes,
    localparam int unsigned GramSlotW = $clog2(GramSlots + 1),
    localparam int unsigned GramLaneW = $clog2(GramLanes),
    localparam int unsigned GramEntryW = $clog2(GramEntries + 1),
    localparam int unsigned GramSrcW = $clog2(MaxCoefs + 2)
) (
    input  logic                         clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         setup,
    input  logic        [    CoefIdxW:0] size,
    output logic                         setup_done,
    output logic        [ GramSlotW-1:0] beat_clocks,
    output logic        [GramEntryW-1:0] entries,
    input  logic                         flush,
    input  logic                         in_valid,
    input  mtp_iq_t                      in_phi     [MaxCoefs],
    input  mtp_iq_t                      in_u,
    input  mtp_iq_t                      in_y,
    input  logic                         in_term,
    input  logic                         in_last,
    output logic                         done,
    input  logic                         rd_valid,
    input  logic        [ GramLaneW-1:0] rd_lane,
    input  logic        [ GramSlotW-1:0] rd_slot,
    output logic signed [      AccW-1:0] rd_re,
    output logic signed [      AccW-1:0] rd_im,
    output logic        [  GramSrcW-1:0] rd_row,
    output logic        [  GramSrcW-1:0] rd_col
);

  localparam int unsigned Lanes = GramLanes;
  localparam int unsigned Slots = GramSlots;
  localparam int unsigned HalfW = AccW / 2;
  localparam int unsigned ProductW = 2 * SampleW;
  localparam int unsigned TermW = ProductW + 1;
  localparam int unsigned TermHighW = TermW - HalfW;
  localparam logic [GramSrcW-1:0] SrcU = GramSrcW'(MaxCoefs);
  localparam logic [GramSrcW-1:0] SrcY = GramSrcW'(MaxCoefs + 1);

  typedef logic [HalfW-1:0] half_t;

  // Entry table walk
  logic tab_used_q[Lanes][Slots];
  logic [GramSrcW-1:0] tab_row_q[Lanes][Slots];
  logic [GramSrcW-1:0] tab_col_q[Lanes][Slots];
  logic walking_q;
  logic [GramSrcW-1:0] walk_row_q;
  logic [GramSrcW-1:0] walk_col_q;
  logic [GramLaneW-1:0] walk_lane_q;
  logic [GramSlotW-1:0] walk_slot_q;
  logic [GramSlotW-1:0] slots_q;
  logic [GramEntryW-1:0] entries_q;
  logic [GramSrcW-1:0] last_index;
  logic walk_row_end;

  assign last_index   = GramSrcW'(size - 1'b1);
  assign walk_row_end = walk_row_q == last_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
      walk_row_q <= '0;
      walk_col_q <= '0;
      walk_lane_q <= '0;
      walk_slot_q <= '0;
      slots_q <= '0;
      entries_q <= '0;
    end else if (setup) begin
      walking_q <= 1'b1;
      walk_row_q <= '0;
      walk_col_q <= '0;
      walk_lane_q <= '0;
      walk_slot_q <= '0;
      slots_q <= '0;
      entries_q <= '0;
    end else if (walking_q) begin
      entries_q <= entries_q + 1'b1;
      slots_q <= walk_slot_q + 1'b1;
      walk_lane_q <= walk_lane_q + 1'b1;
      if (walk_lane_q == GramLaneW'(Lanes - 1)) begin
        walk_slot_q <= walk_slot_q + 1'b1;
      end

      // Upper triangle row by row, then U, then Y
      if (walk_col_q < SrcU) begin
        if (walk_col_q == last_index) begin
          if (walk_row_end) begin
            walk_row_q <= '0;
            walk_col_q <= SrcU;
          end else begin
            walk_row_q <= walk_row_q + 1'b1;
            walk_col_q <= walk_row_q + 1'b1;
          end
        end else begin
          walk_col_q <= walk_col_q + 1'b1;
        end
      end else if (walk_row_end) begin
        walk_row_q <= '0;
        walk_col_q <= SrcY;
        if (walk_col_q == SrcY) begin
          walking_q <= 1'b0;
        end
      end else begin
        walk_row_q <= walk_row_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      for (int l = 0; l < Lanes; l++) begin
        for (int c = 0; c < Slots; c++) begin
          tab_used_q[l][c] <= 1'b0;
        end
      end
    end else if (walking_q && walk_slot_q < GramSlotW'(Slots)) begin
      tab_used_q[walk_lane_q][walk_slot_q] <= 1'b1;
      tab_row_q[walk_lane_q][walk_slot_q]  <= walk_row_q;
      tab_col_q[walk_lane_q][walk_slot_q]  <= walk_col_q;
    end
  end

  assign setup_done  = !walking_q && !setup;
  assign beat_clocks = slots_q;
  assign entries     = entries_q;

  // Beat issue
  mtp_iq_t op_phi_q[MaxCoefs];
  mtp_iq_t op_u_q;
  mtp_iq_t op_y_q;
  logic issuing_q;
  logic [GramSlotW-1:0] issue_slot_q;
  logic take_beat;

  assign take_beat = in_valid && in_term && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
      issue_slot_q <= '0;
    end else if (flush) begin
      issuing_q <= 1'b0;
      issue_slot_q <= '0;
    end else if (take_beat) begin
      issuing_q <= 1'b1;
      issue_slot_q <= '0;
    end else if (issuing_q) begin
      issue_slot_q <= issue_slot_q + 1'b1;
      if (issue_slot_q == slots_q - 1'b1) begin
        issuing_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_beat) begin
      op_phi_q <= in_phi;
      op_u_q   <= in_u;
      op_y_q   <= in_y;
    end
  end

  // Pipeline valids, shared by all lanes
  localparam int unsigned LaneStages = 4;

  logic stage_valid_q[LaneStages];
  logic [GramSlotW-1:0] stage_slot_q[LaneStages];
  logic pipe_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < LaneStages; s++) begin
        stage_valid_q[s] <= 1'b0;
      end
    end else if (flush) begin
      for (int s = 0; s < LaneStages; s++) begin
        stage_valid_q[s] <= 1'b0;
      end
    end else begin
      stage_valid_q[0] <= issuing_q;
      for (int s = 1; s < LaneStages; s++) begin
        stage_valid_q[s] <= stage_valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_slot_q[0] <= issue_slot_q;
    for (int s = 1; s < LaneStages; s++) begin
      stage_slot_q[s] <= stage_slot_q[s-1];
    end
  end

  always_comb begin
    pipe_busy = issuing_q;
    for (int s = 0; s < LaneStages; s++) begin
      pipe_busy = pipe_busy || stage_valid_q[s];
    end
  end

  // End of the stream
  logic last_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pending_q <= 1'b0;
    end else if (flush || done) begin
      last_pending_q <= 1'b0;
    end else if (in_valid && in_last) begin
      last_pending_q <= 1'b1;
    end
  end

  assign done = last_pending_q && !pipe_busy;

  // MAC lanes
  // The read port shares the slot multiplexers of the lanes, which are idle
  // whenever the normalization reads.
  half_t acc_re_lo_q[Lanes][Slots];
  half_t acc_re_hi_q[Lanes][Slots];
  half_t acc_im_lo_q[Lanes][Slots];
  half_t acc_im_hi_q[Lanes][Slots];
  logic [GramSlotW-1:0] lookup_slot;
  logic [GramSlotW-1:0] low_slot;
  logic [GramSlotW-1:0] high_slot;
  half_t lane_re_lo[Lanes];
  half_t lane_im_lo[Lanes];
  half_t lane_re_hi[Lanes];
  half_t lane_im_hi[Lanes];
  logic [GramSrcW-1:0] lane_row[Lanes];
  logic [GramSrcW-1:0] lane_col[Lanes];

  assign lookup_slot = rd_valid ? rd_slot : issue_slot_q;
  assign low_slot = rd_valid ? rd_slot : stage_slot_q[2];
  assign high_slot = rd_valid ? rd_slot : stage_slot_q[3];

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    logic used_q;
    mtp_iq_t left_q;
    mtp_iq_t right_q;
    logic [GramSrcW-1:0] col;
    logic signed [ProductW-1:0] prod_ii_q;
    logic signed [ProductW-1:0] prod_qq_q;
    logic signed [ProductW-1:0] prod_iq_q;
    logic signed [ProductW-1:0] prod_qi_q;
    logic used2_q;
    logic signed [TermW-1:0] term_re_q;
    logic signed [TermW-1:0] term_im_q;
    logic used3_q;
    logic [HalfW:0] sum_re_lo;
    logic [HalfW:0] sum_im_lo;
    logic carry_re_q;
    logic carry_im_q;
    logic [TermHighW-1:0] high_re_q;
    logic [TermHighW-1:0] high_im_q;
    logic used4_q;

    assign lane_row[l] = tab_row_q[l][lookup_slot];
    assign lane_col[l] = tab_col_q[l][lookup_slot];
    assign col = lane_col[l];

    // Operands of conj(left) * right
    always_ff @(posedge clk) begin
      used_q <= tab_used_q[l][issue_slot_q];
      left_q <= op_phi_q[lane_row[l]];
      if (col == SrcU) begin
        right_q <= op_u_q;
      end else if (col == SrcY) begin
        right_q <= op_y_q;
      end else begin
        right_q <= op_phi_q[col];
      end
    end

    // Products
    always_ff @(posedge clk) begin
      prod_ii_q <= left_q.i * right_q.i;
      prod_qq_q <= left_q.q * right_q.q;
      prod_iq_q <= left_q.i * right_q.q;
      prod_qi_q <= left_q.q * right_q.i;
      used2_q   <= used_q;
    end

    // Term
    always_ff @(posedge clk) begin
      term_re_q <= TermW'(prod_ii_q) + TermW'(prod_qq_q);
      term_im_q <= TermW'(prod_iq_q) - TermW'(prod_qi_q);
      used3_q   <= used2_q;
    end

    // Low halves
    assign lane_re_lo[l] = acc_re_lo_q[l][low_slot];
    assign lane_im_lo[l] = acc_im_lo_q[l][low_slot];
    assign lane_re_hi[l] = acc_re_hi_q[l][high_slot];
    assign lane_im_hi[l] = acc_im_hi_q[l][high_slot];
    assign sum_re_lo = {1'b0, lane_re_lo[l]} + {1'b0, term_re_q[HalfW-1:0]};
    assign sum_im_lo = {1'b0, lane_im_lo[l]} + {1'b0, term_im_q[HalfW-1:0]};

    always_ff @(posedge clk) begin
      carry_re_q <= sum_re_lo[HalfW];
      carry_im_q <= sum_im_lo[HalfW];
      high_re_q  <= term_re_q[TermW-1:HalfW];
      high_im_q  <= term_im_q[TermW-1:HalfW];
      used4_q    <= used3_q;
    end

    // Accumulators are cleared at setup. A flush only stops the valids, since
    // the next task clears them again.
    always_ff @(posedge clk) begin
      if (setup) begin
        for (int c = 0; c < Slots; c++) begin
          acc_re_lo_q[l][c] <= '0;
          acc_im_lo_q[l][c] <= '0;
          acc_re_hi_q[l][c] <= '0;
          acc_im_hi_q[l][c] <= '0;
        end
      end else begin
        if (stage_valid_q[2] && used3_q) begin
          acc_re_lo_q[l][stage_slot_q[2]] <= sum_re_lo[HalfW-1:0];
          acc_im_lo_q[l][stage_slot_q[2]] <= sum_im_lo[HalfW-1:0];
        end
        if (stage_valid_q[3] && used4_q) begin
          acc_re_hi_q[l][stage_slot_q[3]] <= lane_re_hi[l] + HalfW'($signed(
              high_re_q
          )) + HalfW'(carry_re_q);
          acc_im_hi_q[l][stage_slot_q[3]] <= lane_im_hi[l] + HalfW'($signed(
              high_im_q
          )) + HalfW'(carry_im_q);
        end
      end
    end
  end

  // Read port
  always_ff @(posedge clk) begin
    if (rd_valid) begin
      rd_re  <= {lane_re_hi[rd_lane], lane_re_lo[rd_lane]};
      rd_im  <= {lane_im_hi[rd_lane], lane_im_lo[rd_lane]};
      rd_row <= lane_row[rd_lane];
      rd_col <= lane_col[rd_lane];
    end
  end

`ifndef SYNTHESIS
  a_beat_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_beat |-> !issuing_q || issue_slot_q == slots_q - 1'b1);

  a_no_beat_in_setup :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> setup_done);

  a_walk_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking_q && !setup |-> walk_slot_q < GramSlotW'(Slots));

  a_read_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> !pipe_busy && rd_slot < GramSlotW'(Slots));

  a_size_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup |-> size >= 1 && size <= (CoefIdxW + 1)'(MaxCoefs));
`endif

endmodule
