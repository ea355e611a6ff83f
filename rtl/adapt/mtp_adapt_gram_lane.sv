// One complex MAC lane of the Gram accumulation. The lane holds the row and
// column of each of its slots, and for every issued slot it multiplies
// conj(left) by right from the beat registers and adds the term to that
// slot's accumulator. Each 48-bit accumulator is split into a low and a high
// half that are added one clock apart, which keeps every carry chain to 24 bits.
module mtp_adapt_gram_lane
  import mtp_pkg::*;
#(
    localparam int unsigned GramEntries = MaxCoefs * (MaxCoefs + 1) / 2 + 2 * MaxCoefs,
    localparam int unsigned GramSlots = (GramEntries + GramLanes - 1) / GramLanes,
    localparam int unsigned GramSlotW = $clog2(GramSlots + 1),
    localparam int unsigned GramSrcW = $clog2(MaxCoefs + 2)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        setup,
    input  logic                        table_write,
    input  logic        [GramSlotW-1:0] table_slot,
    input  logic        [ GramSrcW-1:0] table_row,
    input  logic        [ GramSrcW-1:0] table_col,
    input  mtp_iq_t                     op_phi         [MaxCoefs],
    input  mtp_iq_t                     op_u,
    input  mtp_iq_t                     op_y,
    input  logic        [GramSlotW-1:0] issue_slot,
    input  logic        [GramSlotW-1:0] lookup_slot,
    input  logic        [GramSlotW-1:0] low_slot,
    input  logic        [GramSlotW-1:0] high_slot,
    input  logic                        low_write,
    input  logic        [GramSlotW-1:0] low_write_slot,
    input  logic                        high_write,
    input  logic        [GramSlotW-1:0] high_write_slot,
    output logic signed [     AccW-1:0] acc_re,
    output logic signed [     AccW-1:0] acc_im,
    output logic        [ GramSrcW-1:0] row,
    output logic        [ GramSrcW-1:0] col
);

  localparam int unsigned Slots = GramSlots;
  localparam int unsigned HalfW = AccW / 2;
  localparam int unsigned ProductW = 2 * SampleW;
  localparam int unsigned TermW = ProductW + 1;
  localparam int unsigned TermHighW = TermW - HalfW;
  localparam logic [GramSrcW-1:0] SrcU = GramSrcW'(MaxCoefs);
  localparam logic [GramSrcW-1:0] SrcY = GramSrcW'(MaxCoefs + 1);

  typedef logic [HalfW-1:0] half_t;

  // Entry table
  logic table_used_q[Slots];
  logic [GramSrcW-1:0] table_row_q[Slots];
  logic [GramSrcW-1:0] table_col_q[Slots];

  // Every slot is decoded on its own rather than written at an index, because
  // synthesis rounds an indexed array that is cleared as a whole up to 32 words.
  always_ff @(posedge clk) begin
    for (int c = 0; c < Slots; c++) begin
      if (setup) begin
        table_used_q[c] <= 1'b0;
      end else if (table_write && table_slot == GramSlotW'(c)) begin
        table_used_q[c] <= 1'b1;
        table_row_q[c]  <= table_row;
        table_col_q[c]  <= table_col;
      end
    end
  end

  assign row = table_row_q[lookup_slot];
  assign col = table_col_q[lookup_slot];

  // Slot flags along the pipeline
  logic used_q;
  logic used2_q;
  logic used3_q;
  logic used4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q  <= 1'b0;
      used2_q <= 1'b0;
      used3_q <= 1'b0;
      used4_q <= 1'b0;
    end else begin
      used_q  <= table_used_q[issue_slot];
      used2_q <= used_q;
      used3_q <= used2_q;
      used4_q <= used3_q;
    end
  end

  // Operands of conj(left) * right
  mtp_iq_t left_q;
  mtp_iq_t right_q;

  always_ff @(posedge clk) begin
    left_q <= op_phi[row];
    if (col == SrcU) begin
      right_q <= op_u;
    end else if (col == SrcY) begin
      right_q <= op_y;
    end else begin
      right_q <= op_phi[col];
    end
  end

  // Products
  logic signed [ProductW-1:0] prod_ii_q;
  logic signed [ProductW-1:0] prod_qq_q;
  logic signed [ProductW-1:0] prod_iq_q;
  logic signed [ProductW-1:0] prod_qi_q;

  always_ff @(posedge clk) begin
    prod_ii_q <= left_q.i * right_q.i;
    prod_qq_q <= left_q.q * right_q.q;
    prod_iq_q <= left_q.i * right_q.q;
    prod_qi_q <= left_q.q * right_q.i;
  end

  // Term
  logic signed [TermW-1:0] term_re_q;
  logic signed [TermW-1:0] term_im_q;

  always_ff @(posedge clk) begin
    term_re_q <= TermW'(prod_ii_q) + TermW'(prod_qq_q);
    term_im_q <= TermW'(prod_iq_q) - TermW'(prod_qi_q);
  end

  // Low halves
  half_t acc_re_lo_q[Slots];
  half_t acc_re_hi_q[Slots];
  half_t acc_im_lo_q[Slots];
  half_t acc_im_hi_q[Slots];
  half_t re_lo;
  half_t im_lo;
  half_t re_hi;
  half_t im_hi;
  logic [HalfW:0] sum_re_lo;
  logic [HalfW:0] sum_im_lo;
  logic carry_re_q;
  logic carry_im_q;
  logic [TermHighW-1:0] high_re_q;
  logic [TermHighW-1:0] high_im_q;

  assign re_lo = acc_re_lo_q[low_slot];
  assign im_lo = acc_im_lo_q[low_slot];
  assign re_hi = acc_re_hi_q[high_slot];
  assign im_hi = acc_im_hi_q[high_slot];
  assign sum_re_lo = {1'b0, re_lo} + {1'b0, term_re_q[HalfW-1:0]};
  assign sum_im_lo = {1'b0, im_lo} + {1'b0, term_im_q[HalfW-1:0]};

  always_ff @(posedge clk) begin
    carry_re_q <= sum_re_lo[HalfW];
    carry_im_q <= sum_im_lo[HalfW];
    high_re_q  <= term_re_q[TermW-1:HalfW];
    high_im_q  <= term_im_q[TermW-1:HalfW];
  end

  // Accumulators are cleared at setup and decoded per slot like the table. A
  // flush only stops the valids, since the next task clears them again.
  always_ff @(posedge clk) begin
    for (int c = 0; c < Slots; c++) begin
      if (setup) begin
        acc_re_lo_q[c] <= '0;
        acc_im_lo_q[c] <= '0;
        acc_re_hi_q[c] <= '0;
        acc_im_hi_q[c] <= '0;
      end else begin
        if (low_write && used3_q && low_write_slot == GramSlotW'(c)) begin
          acc_re_lo_q[c] <= sum_re_lo[HalfW-1:0];
          acc_im_lo_q[c] <= sum_im_lo[HalfW-1:0];
        end
        if (high_write && used4_q && high_write_slot == GramSlotW'(c)) begin
          acc_re_hi_q[c] <= re_hi + HalfW'($signed(high_re_q)) + HalfW'(carry_re_q);
          acc_im_hi_q[c] <= im_hi + HalfW'($signed(high_im_q)) + HalfW'(carry_im_q);
        end
      end
    end
  end

  // Read share
  assign acc_re = {re_hi, re_lo};
  assign acc_im = {im_hi, im_lo};

`ifndef SYNTHESIS
  localparam int unsigned WideW = HalfW + 1;

  logic [WideW-1:0] wide_re_hi;
  logic [WideW-1:0] wide_im_hi;

  assign wide_re_hi = {re_hi[HalfW-1], re_hi} + WideW'($signed(high_re_q)) + WideW'(carry_re_q);
  assign wide_im_hi = {im_hi[HalfW-1], im_hi} + WideW'($signed(high_im_q)) + WideW'(carry_im_q);

  a_writes_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (low_write && used3_q |-> low_write_slot < GramSlotW'(Slots)) and
      (high_write && used4_q |-> high_write_slot < GramSlotW'(Slots)));

  // Every sum stays below 2^44 in magnitude, so the high halves never wrap
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      high_write && used4_q && !setup |->
      wide_re_hi[HalfW] == wide_re_hi[HalfW-1] && wide_im_hi[HalfW] == wide_im_hi[HalfW-1]);
`endif

endmodule
