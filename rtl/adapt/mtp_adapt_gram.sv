// Gram accumulation of the adaptation engine. Sixteen complex MAC lanes share
// the M(M+1)/2 + 2M entries, lane l owning the entries g with g mod 16 = l, so
// every term beat is issued as one slot per clock for ceil(entries / 16)
// clocks. We walk the entries once at setup to fill the row and column tables
// of the lanes, and the lanes share the beat registers, valids and read port.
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
  localparam logic [GramSrcW-1:0] SrcU = GramSrcW'(MaxCoefs);
  localparam logic [GramSrcW-1:0] SrcY = GramSrcW'(MaxCoefs + 1);

  // Entry table walk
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

  logic table_write;

  assign table_write = walking_q && walk_slot_q < GramSlotW'(Slots);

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
  logic [GramSlotW-1:0] lookup_slot;
  logic [GramSlotW-1:0] low_slot;
  logic [GramSlotW-1:0] high_slot;
  logic signed [AccW-1:0] lane_re[Lanes];
  logic signed [AccW-1:0] lane_im[Lanes];
  logic [GramSrcW-1:0] lane_row[Lanes];
  logic [GramSrcW-1:0] lane_col[Lanes];

  assign lookup_slot = rd_valid ? rd_slot : issue_slot_q;
  assign low_slot = rd_valid ? rd_slot : stage_slot_q[2];
  assign high_slot = rd_valid ? rd_slot : stage_slot_q[3];

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    mtp_adapt_gram_lane u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .setup          (setup),
        .table_write    (table_write && walk_lane_q == GramLaneW'(l)),
        .table_slot     (walk_slot_q),
        .table_row      (walk_row_q),
        .table_col      (walk_col_q),
        .op_phi         (op_phi_q),
        .op_u           (op_u_q),
        .op_y           (op_y_q),
        .issue_slot     (issue_slot_q),
        .lookup_slot    (lookup_slot),
        .low_slot       (low_slot),
        .high_slot      (high_slot),
        .low_write      (stage_valid_q[2]),
        .low_write_slot (stage_slot_q[2]),
        .high_write     (stage_valid_q[3]),
        .high_write_slot(stage_slot_q[3]),
        .acc_re         (lane_re[l]),
        .acc_im         (lane_im[l]),
        .row            (lane_row[l]),
        .col            (lane_col[l])
    );
  end

  // Read port
  always_ff @(posedge clk) begin
    if (rd_valid) begin
      rd_re  <= lane_re[rd_lane];
      rd_im  <= lane_im[rd_lane];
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
