// LUT conversion of the coefficient manager. It evaluates each branch's
// polynomial at r = m/64 by Horner's rule on the shared multiply-add chain
// and writes the 8 x 64 entries into the inactive bank. Grid points are
// handled in batches of eight, both rails each, so a pass of 16 independent
// operations covers the chain latency and the units take one operation per
// clock. Entries leave through a small FIFO, and a batch starts only when the
// FIFO has room for all of its entries, because the chain cannot stall.
module mtp_coef_lut
  import mtp_pkg::*;
#(
    parameter int unsigned TagW = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               start,
    input logic                               abort,
    input logic [  ChainIdxW-1:0]             chain,
    input logic                               bank,
    input logic [DpdBranches-1:0][OrderW-1:0] order_cfg,

    // Trial set read
    output logic                    rd_en,
    output logic     [CoefIdxW-1:0] rd_index,
    input  mtp_cfp_t                rd_data,

    // Multiply-add chain and float to integer
    output logic                  op_valid,
    output mtp_fp_t               op_a,
    output mtp_fp_t               op_b,
    output mtp_fp_t               op_c,
    output logic    [   TagW-1:0] op_tag,
    input  logic                  res_valid,
    input  logic    [   TagW-1:0] res_tag,
    input  mtp_fp_t               res_value,
    output logic                  f2i_valid,
    input  logic                  f2i_out_valid,
    input  logic    [SampleW-1:0] f2i_result,

    output logic        lut_wr_valid,
    input  logic        lut_wr_ready,
    output mtp_lut_wr_t lut_wr,

    output logic busy,
    output logic first_write,
    output logic done
);

  localparam int unsigned BranchW = $clog2(DpdBranches);
  localparam int unsigned PointsPerBatch = 8;
  localparam int unsigned Lanes = 2 * PointsPerBatch;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned BatchW = LutIdxW - $clog2(PointsPerBatch);
  localparam int unsigned PassW = 4;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned Entries = DpdBranches * LutEntries;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned DrainCycles = 16;
  localparam mtp_fp_t FpScale = 32'h4680_0000;
  localparam mtp_fp_t FpMinusZero = 32'h8000_0000;

  if (Lanes <= FpMulLatency + FpAddLatency + 2) begin : g_short_pass
    $error("mtp_coef_lut: a pass must be longer than the multiply-add chain");
  end

  typedef enum logic [2:0] {
    LutIdle,
    LutTop,
    LutFirst,
    LutPass,
    LutFlush,
    LutDrain
  } lut_state_e;

  // m / 64 as a single, exact
  function automatic mtp_fp_t grid_point(logic [LutIdxW-1:0] m);
    grid_point = '0;
    for (int bit_index = 0; bit_index < LutIdxW; bit_index++) begin
      if (m[bit_index]) begin
        grid_point = {1'b0, 8'(127 - LutIdxW + bit_index), ({m, 17'b0} << (LutIdxW - bit_index))};
      end
    end
  endfunction

  function automatic logic [CoefIdxW-1:0] prefix_sum(logic [DpdBranches-1:0][OrderW-1:0] orders,
                                                     int count);
    prefix_sum = '0;
    for (int b = 0; b < DpdBranches; b++) begin
      if (b < count) begin
        prefix_sum = prefix_sum + CoefIdxW'(orders[b]);
      end
    end
  endfunction

  // Branch layout, captured at start
  logic [DpdBranches-1:0][OrderW-1:0] order_q;
  logic [DpdBranches-1:0][CoefIdxW-1:0] base_q;
  logic [ChainIdxW-1:0] chain_q;
  logic bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q <= '0;
      base_q  <= '0;
      chain_q <= '0;
      bank_q  <= 1'b0;
    end else if (start) begin
      order_q <= order_cfg;
      chain_q <= chain;
      bank_q  <= bank;
      for (int b = 0; b < DpdBranches; b++) begin
        base_q[b] <= prefix_sum(order_cfg, b);
      end
    end
  end

  // Sequencer state
  lut_state_e state_q;
  logic [BranchW-1:0] branch_q;
  logic [BatchW-1:0] batch_q;
  logic [PassW-1:0] pass_q;
  logic [LaneW-1:0] lane_q;
  logic [$clog2(DrainCycles+1)-1:0] drain_q;
  mtp_cfp_t top_q;
  logic [FifoCountW-1:0] reserved_q;

  // Current branch
  logic [OrderW-1:0] order;
  logic cross_branch;
  logic [CoefIdxW-1:0] base;
  logic [PassW-1:0] last_pass;
  logic steps_left;
  logic scale_pass;
  logic room;
  logic batch_start;
  logic pass_end;
  logic batch_end;
  logic fifo_pop;
  logic fifo_push;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic [FifoCountW-1:0] fifo_count;

  assign order = order_q[branch_q];
  assign cross_branch = branch_q >= BranchW'(DpdMemBranches);
  assign base = base_q[branch_q];
  assign last_pass = (order == '0) ? '0 : PassW'(order) - PassW'(1) + PassW'(cross_branch);
  assign scale_pass = pass_q == last_pass;
  assign steps_left = pass_q + PassW'(2) <= PassW'(order);
  assign room = reserved_q <= FifoCountW'(FifoDepth - PointsPerBatch);
  assign batch_start = (state_q == LutTop) && room && !abort;
  assign pass_end = (state_q == LutPass) && (lane_q == LaneW'(Lanes - 1));
  assign batch_end = pass_end && scale_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LutIdle;
      branch_q <= '0;
      batch_q <= '0;
      pass_q <= '0;
      lane_q <= '0;
      drain_q <= '0;
      reserved_q <= '0;
    end else begin
      if (start) begin
        reserved_q <= '0;
      end else begin
        reserved_q <= reserved_q + (batch_start ? FifoCountW'(PointsPerBatch) : '0)
            - FifoCountW'(fifo_pop);
      end

      case (state_q)
        LutIdle: begin
          if (start) begin
            state_q  <= LutTop;
            branch_q <= '0;
            batch_q  <= '0;
          end
        end
        LutTop: begin
          if (batch_start) begin
            state_q <= LutFirst;
          end
        end
        LutFirst: begin
          state_q <= LutPass;
          pass_q  <= '0;
          lane_q  <= '0;
        end
        LutPass: begin
          lane_q <= lane_q + LaneW'(1);
          if (batch_end) begin
            batch_q <= batch_q + BatchW'(1);
            if (batch_q == '1) begin
              branch_q <= branch_q + BranchW'(1);
            end
            state_q <= (batch_q == '1 && branch_q == '1) ? LutFlush : LutTop;
          end else if (pass_end) begin
            pass_q <= pass_q + PassW'(1);
          end
        end
        LutFlush: begin
          if (done) begin
            state_q <= LutIdle;
          end
        end
        LutDrain: begin
          drain_q <= drain_q - 1'b1;
          if (drain_q == '0 && fifo_count == '0) begin
            state_q <= LutIdle;
          end
        end
        default: state_q <= LutIdle;
      endcase

      if (abort && state_q != LutIdle && state_q != LutDrain) begin
        state_q <= LutDrain;
        drain_q <= DrainCycles[$clog2(DrainCycles+1)-1:0];
      end
    end
  end

  // Coefficient reads: the top one before a batch, then each pass's addend
  // during the last lane of the pass before, so rd_data holds it for the
  // whole pass.
  always_comb begin
    rd_en = 1'b0;
    rd_index = '0;
    if (batch_start && order != '0) begin
      rd_en = 1'b1;
      rd_index = base + CoefIdxW'(order) - CoefIdxW'(1);
    end else if (state_q == LutFirst && order >= OrderW'(2)) begin
      rd_en = 1'b1;
      rd_index = base + CoefIdxW'(order) - CoefIdxW'(2);
    end else if (pass_end && !scale_pass && pass_q + PassW'(3) <= PassW'(order)) begin
      rd_en = 1'b1;
      rd_index = base + CoefIdxW'(order) - CoefIdxW'(3) - CoefIdxW'(pass_q);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == LutFirst) begin
      top_q <= rd_data;
    end
  end

  // Accumulators, one per lane
  mtp_fp_t acc_q[Lanes];
  logic lane_rail;
  logic [LutIdxW-1:0] point;
  mtp_fp_t source;

  assign lane_rail = lane_q[0];
  assign point = {batch_q, lane_q[LaneW-1:1]};

  always_comb begin
    if (pass_q != '0) begin
      source = acc_q[lane_q];
    end else if (order == '0) begin
      source = '0;
    end else begin
      source = lane_rail ? top_q.im : top_q.re;
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid && !res_tag[LaneW]) begin
      acc_q[res_tag[LaneW-1:0]] <= res_value;
    end
  end

  assign op_valid = state_q == LutPass;
  assign op_a = source;
  assign op_b = scale_pass ? FpScale : grid_point(point);
  assign op_c = steps_left ? (lane_rail ? rd_data.im : rd_data.re) : FpMinusZero;
  assign op_tag = TagW'({scale_pass, lane_q});
  assign f2i_valid = res_valid && res_tag[LaneW] && state_q != LutDrain && state_q != LutIdle;

  // Entry assembly and FIFO
  logic have_real_q;
  logic [SampleW-1:0] real_q;
  logic [EntryW-1:0] push_entry_q;
  logic [EntryW-1:0] sent_q;
  mtp_lut_wr_t fifo_in;
  mtp_lut_wr_t fifo_out;
  logic port_fire;

  assign fifo_push = f2i_out_valid && have_real_q && state_q != LutDrain;

  always_comb begin
    fifo_in.chain  = chain_q;
    fifo_in.bank   = bank_q;
    fifo_in.branch = push_entry_q[EntryW-1:LutIdxW];
    fifo_in.entry  = push_entry_q[LutIdxW-1:0];
    fifo_in.gain.i = real_q;
    fifo_in.gain.q = f2i_result;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_real_q <= 1'b0;
      real_q <= '0;
      push_entry_q <= '0;
      sent_q <= '0;
    end else begin
      if (start) begin
        have_real_q <= 1'b0;
        push_entry_q <= '0;
        sent_q <= '0;
      end else if (f2i_out_valid) begin
        have_real_q <= !have_real_q;
        if (!have_real_q) begin
          real_q <= f2i_result;
        end else begin
          push_entry_q <= push_entry_q + EntryW'(1);
        end
      end
      if (port_fire) begin
        sent_q <= sent_q + EntryW'(1);
      end
    end
  end

  mtp_fifo #(
      .data_t(mtp_lut_wr_t),
      .Depth (FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_push),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  // On an abort the FIFO is emptied without writing
  assign lut_wr_valid = fifo_out_valid && state_q != LutDrain && !abort;
  assign lut_wr = fifo_out;
  assign port_fire = lut_wr_valid && lut_wr_ready;
  assign fifo_pop = port_fire || (fifo_out_valid && state_q == LutDrain);

  assign busy = state_q != LutIdle;
  assign first_write = port_fire && sent_q == '0;
  assign done = port_fire && sent_q == EntryW'(Entries - 1);

  // Assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready)
  else $error("mtp_coef_lut: entry FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= reserved_q)
  else $error("mtp_coef_lut: more entries held than reserved");

  assert property (@(posedge clk) disable iff (!rst_n)
      lut_wr_valid && !lut_wr_ready && !abort |=> lut_wr_valid && $stable(
      lut_wr
  ))
  else $error("mtp_coef_lut: LUT write changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == LutIdle)
  else $error("mtp_coef_lut: start while busy");
`endif

endmodule
