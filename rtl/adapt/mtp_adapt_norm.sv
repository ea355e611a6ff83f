// Normalization of the Gram accumulators and load of the solver. We walk the
// entries twice through the Gram read port. The first pass ORs the magnitudes
// of all real and imaginary parts, whose leading one is the shared exponent E,
// and the second converts every entry to single precision scaled by 2^-E and
// hands it to the solver with its kind, row and column.
module mtp_adapt_norm
  import mtp_pkg::*;
#(
    localparam int unsigned GramEntries = MaxCoefs * (MaxCoefs + 1) / 2 + 2 * MaxCoefs,
    localparam int unsigned GramSlots = (GramEntries + GramLanes - 1) / GramLanes,
    localparam int unsigned GramSlotW = $clog2(GramSlots + 1),
    localparam int unsigned GramLaneW = $clog2(GramLanes),
    localparam int unsigned GramEntryW = $clog2(GramEntries + 1),
    localparam int unsigned GramSrcW = $clog2(MaxCoefs + 2),
    localparam int unsigned ExponentW = $clog2(AccW)
) (
    input  logic                         clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         start,
    input  logic        [GramEntryW-1:0] entries,
    input  logic                         flush,
    output logic                         busy,
    output logic        [ ExponentW-1:0] exponent,
    output logic                         rd_valid,
    output logic        [ GramLaneW-1:0] rd_lane,
    output logic        [ GramSlotW-1:0] rd_slot,
    input  logic signed [      AccW-1:0] rd_re,
    input  logic signed [      AccW-1:0] rd_im,
    input  logic        [  GramSrcW-1:0] rd_row,
    input  logic        [  GramSrcW-1:0] rd_col,
    output logic                         ld_valid,
    output logic        [           1:0] ld_kind,
    output logic        [  CoefIdxW-1:0] ld_row,
    output logic        [  CoefIdxW-1:0] ld_col,
    output mtp_cfp_t                     ld_data,
    output logic                         done
);

  localparam int unsigned HalfW = AccW / 2;
  localparam int unsigned I2fLatency = 3;
  localparam logic [GramSrcW-1:0] SrcU = GramSrcW'(MaxCoefs);
  localparam logic [GramSrcW-1:0] SrcY = GramSrcW'(MaxCoefs + 1);
  localparam logic [1:0] KindGram = 2'd0;
  localparam logic [1:0] KindU = 2'd1;
  localparam logic [1:0] KindY = 2'd2;

  typedef enum logic [2:0] {
    Idle,
    Scan,
    ScanDrain,
    Load,
    LoadDrain
  } state_e;

  state_e state_q;
  logic walk_q;
  logic [GramEntryW-1:0] walk_count_q;
  logic [GramLaneW-1:0] walk_lane_q;
  logic [GramSlotW-1:0] walk_slot_q;
  logic walk_end;
  logic scan_quiet;
  logic load_quiet;

  assign walk_end = walk_count_q == entries - 1'b1;

  // Passes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= Idle;
      walk_q <= 1'b0;
      walk_count_q <= '0;
      walk_lane_q <= '0;
      walk_slot_q <= '0;
    end else if (flush) begin
      state_q <= Idle;
      walk_q  <= 1'b0;
    end else begin
      if (walk_q) begin
        walk_count_q <= walk_count_q + 1'b1;
        walk_lane_q  <= walk_lane_q + 1'b1;
        if (walk_lane_q == GramLaneW'(GramLanes - 1)) begin
          walk_slot_q <= walk_slot_q + 1'b1;
        end
        if (walk_end) begin
          walk_q <= 1'b0;
        end
      end

      case (state_q)
        Idle: begin
          if (start) begin
            state_q <= Scan;
            walk_q <= 1'b1;
            walk_count_q <= '0;
            walk_lane_q <= '0;
            walk_slot_q <= '0;
          end
        end
        Scan: begin
          if (walk_q && walk_end) begin
            state_q <= ScanDrain;
          end
        end
        ScanDrain: begin
          if (scan_quiet) begin
            state_q <= Load;
            walk_q <= 1'b1;
            walk_count_q <= '0;
            walk_lane_q <= '0;
            walk_slot_q <= '0;
          end
        end
        Load: begin
          if (walk_q && walk_end) begin
            state_q <= LoadDrain;
          end
        end
        LoadDrain: begin
          if (load_quiet) begin
            state_q <= Idle;
          end
        end
        default: begin
          state_q <= Idle;
        end
      endcase
    end
  end

  assign rd_valid = walk_q;
  assign rd_lane  = walk_lane_q;
  assign rd_slot  = walk_slot_q;
  assign busy     = state_q != Idle;

  // Read returns
  logic read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= walk_q && !flush;
    end
  end

  // Magnitude scan
  // The 48-bit negate is split at the middle, the low half with its carry in
  // the first stage and the high half in the second.
  logic scan_valid_q;
  logic [HalfW:0] low_re_q;
  logic [HalfW:0] low_im_q;
  logic [HalfW-1:0] high_re_q;
  logic [HalfW-1:0] high_im_q;
  logic [AccW-1:0] magnitude_or_q;
  logic [AccW-1:0] magnitude_re;
  logic [AccW-1:0] magnitude_im;
  logic [ExponentW-1:0] exponent_q;
  logic [ExponentW-1:0] leading_one;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_q <= 1'b0;
    end else begin
      scan_valid_q <= read_q && state_q == Scan || read_q && state_q == ScanDrain;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_re[AccW-1]) begin
      low_re_q  <= {1'b0, ~rd_re[HalfW-1:0]} + 1'b1;
      high_re_q <= ~rd_re[AccW-1:HalfW];
    end else begin
      low_re_q  <= {1'b0, rd_re[HalfW-1:0]};
      high_re_q <= rd_re[AccW-1:HalfW];
    end
    if (rd_im[AccW-1]) begin
      low_im_q  <= {1'b0, ~rd_im[HalfW-1:0]} + 1'b1;
      high_im_q <= ~rd_im[AccW-1:HalfW];
    end else begin
      low_im_q  <= {1'b0, rd_im[HalfW-1:0]};
      high_im_q <= rd_im[AccW-1:HalfW];
    end
  end

  assign magnitude_re = {high_re_q + HalfW'(low_re_q[HalfW]), low_re_q[HalfW-1:0]};
  assign magnitude_im = {high_im_q + HalfW'(low_im_q[HalfW]), low_im_q[HalfW-1:0]};

  always_ff @(posedge clk) begin
    if (start) begin
      magnitude_or_q <= '0;
    end else if (scan_valid_q) begin
      magnitude_or_q <= magnitude_or_q | magnitude_re | magnitude_im;
    end
  end

  always_comb begin
    leading_one = '0;
    for (int b = 1; b < AccW; b++) begin
      if (magnitude_or_q[b]) begin
        leading_one = ExponentW'(b);
      end
    end
  end

  assign scan_quiet = !read_q && !scan_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exponent_q <= '0;
    end else if (state_q == ScanDrain && scan_quiet) begin
      exponent_q <= leading_one;
    end
  end

  assign exponent = exponent_q;

  // Conversion
  logic convert_valid;
  logic out_valid_re;
  logic out_valid_im;
  mtp_fp_t out_re;
  mtp_fp_t out_im;
  logic [GramSrcW-1:0] side_row;
  logic [GramSrcW-1:0] side_col;
  logic [I2fLatency-1:0] load_pending_q;

  assign convert_valid = read_q && (state_q == Load || state_q == LoadDrain);

  mtp_fp_i2f u_i2f_re (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (convert_valid),
      .a        (rd_re),
      .scale    (exponent_q),
      .out_valid(out_valid_re),
      .result   (out_re)
  );

  mtp_fp_i2f u_i2f_im (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (convert_valid),
      .a        (rd_im),
      .scale    (exponent_q),
      .out_valid(out_valid_im),
      .result   (out_im)
  );

  mtp_delay #(
      .data_t(logic [GramSrcW-1:0]),
      .Depth (I2fLatency),
      .Reset (1'b0)
  ) u_row_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rd_row),
      .q    (side_row)
  );

  mtp_delay #(
      .data_t(logic [GramSrcW-1:0]),
      .Depth (I2fLatency),
      .Reset (1'b0)
  ) u_col_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rd_col),
      .q    (side_col)
  );

  // Conversions still in flight after a flush are dropped here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending_q <= '0;
    end else if (flush) begin
      load_pending_q <= '0;
    end else begin
      load_pending_q <= {load_pending_q[I2fLatency-2:0], convert_valid};
    end
  end

  assign load_quiet = !read_q && load_pending_q == '0;

  always_comb begin
    ld_valid = load_pending_q[I2fLatency-1];
    ld_row   = side_row;
    ld_data  = '{re: out_re, im: out_im};
    if (side_col == SrcU) begin
      ld_kind = KindU;
      ld_col  = '0;
    end else if (side_col == SrcY) begin
      ld_kind = KindY;
      ld_col  = '0;
    end else begin
      ld_kind = KindGram;
      ld_col  = side_col;
    end
  end

  assign done = state_q == LoadDrain && load_quiet && !flush;

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == Idle);

  a_entries_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> entries != '0 && entries <= GramEntryW'(GramEntries));

  a_i2f_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) ld_valid |-> out_valid_re && out_valid_im);

  a_exponent_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == Load |-> (magnitude_or_q >> exponent_q) <= AccW'(1));

  a_gram_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_valid && ld_kind == KindGram |-> ld_row <= ld_col);
`endif

endmodule
