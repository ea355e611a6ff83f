// Observation path: chain select and settle, feedback DC removal, the two capture writers
// and the capture screening. A capture allocates a slot in the capture memory, takes N/2
// pairs of the selected chain's reference and of the feedback from the same clock on, and
// pushes one 256-bit word per writer every four clocks. A commit marker on a captured
// reference pair discards the capture and starts it again, and at the end the slot is kept
// once both writer FIFOs are empty.
module mtp_obs
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 4,
    parameter type req_t = mtp_cap_req_t,
    localparam int unsigned LevelW = 3,
    localparam int unsigned CountW = 16,
    localparam int unsigned PowerW = 48
) (
    input logic clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // The capture memory reads cap_len, so that field is unused here.
    /* verilator lint_off UNUSEDSIGNAL */
    input mtp_obs_cfg_t obs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic cap_start,
    input logic [ChainIdxW-1:0] cap_chain,
    input mtp_tx_pair_t [NumChains-1:0] ref_pairs,
    input logic [4*FeedbackW-1:0] fb_data,
    input logic fb_valid,
    output logic [ChainIdxW-1:0] obs_sel,
    // Capture memory
    output logic ref_push_valid,
    output req_t ref_push,
    output logic fb_push_valid,
    output req_t fb_push,
    input logic [LevelW-1:0] ref_level,
    input logic [LevelW-1:0] fb_level,
    output logic alloc_valid,
    input logic alloc_ok,
    input logic [CapSlotW-1:0] alloc_slot,
    output logic cap_end_valid,
    output logic [CapSlotW-1:0] cap_end_slot,
    output logic cap_end_keep,
    input logic [CapLenW-1:0] eff_len,
    // Status
    output logic cap_busy,
    output logic cap_done,
    output logic cap_fail,
    output logic cap_discard,
    output logic [CapSlotW-1:0] cap_slot,
    output logic [CountW-1:0] cap_sat_count,
    output logic [CountW-1:0] cap_drop_count,
    output logic [PowerW-1:0] cap_ref_power,
    output logic [PowerW-1:0] cap_fb_power,
    output logic cap_flat
);

  localparam int unsigned PairCountW = 12;
  localparam int unsigned WordCountW = 11;
  localparam int unsigned WordPairs = 4;
  localparam int unsigned FlushW = 5;
  // The last window pair reaches the ratio result 13 clocks later (three stages here, four in the
  // power sums and six in the ratio check), and we keep two clocks of margin.
  localparam logic [FlushW-1:0] FlushCycles = 5'd15;
  localparam logic [CapAddrW-1:0] FbRegion = CapAddrW'(CapWords / 2);
  localparam int unsigned MarkW = 2;
  localparam mtp_rail_t DropMark = 16'sd2;
  localparam logic [ChainIdxW-1:0] LastChain = ChainIdxW'(NumChains - 1);

  typedef enum logic [2:0] {
    StIdle,
    StSettle,
    StAlloc,
    StRun,
    StFlush,
    StDiscard
  } state_e;

  state_e state_q;
  state_e state_next;
  logic [11:0] settle_q;
  logic [PairCountW-1:0] pair_count_q;
  logic [FlushW-1:0] flush_count_q;
  logic [CapSlotW-1:0] slot_q;
  logic [CapLenW-1:0] len_q;
  logic [CountW-1:0] flat_len_q;
  logic [CountW-1:0] sat_limit_q;
  logic [CountW-1:0] drop_limit_q;
  logic [CountW-1:0] ratio_lo_q;
  logic [CountW-1:0] ratio_hi_q;
  logic [ChainIdxW-1:0] chain_request;
  logic start_accept;
  logic chain_switch;
  logic alloc_take;
  logic last_pair;
  logic levels_empty;
  logic finish;
  logic discard_end;
  logic kill;
  logic screen_fail;
  logic ratio_pass;

  // Stage 1: port registers
  mtp_fb_pair_t fb_s1;
  logic fb_valid_s1;
  mtp_tx_pair_t ref_s1;
  logic take_s1;
  logic [3:0] dc_shift_s1;
  logic dc_update_s1;
  logic dc_clear_s1;

  // Stage 2: DC removal
  logic take_s2;
  logic fb_valid_s2;
  logic sat0_s2;
  logic sat1_s2;
  mtp_pair_t ref_s2;

  // Stage 3: packing
  logic take_s3;
  logic fb_valid_s3;
  logic sat0_s3;
  logic sat1_s3;
  mtp_pair_t ref_s3;
  logic signed [FeedbackW-1:0] y0_i;
  logic signed [FeedbackW-1:0] y1_i;
  logic signed [FeedbackW-1:0] y0_q;
  logic signed [FeedbackW-1:0] y1_q;
  mtp_pair_t fb_word_pair;
  mtp_pair_t fb_power_pair;
  logic [1:0] pack_pos_q;
  logic [WordCountW-1:0] word_count_q;
  logic [WordPairs-2:0][63:0] ref_pack_q;
  logic [WordPairs-2:0][63:0] fb_pack_q;
  logic [CapAddrW-1:0] word_base;
  logic [CapAddrW-1:0] word_addr;
  logic push_next;

  logic [CountW-1:0] sat_count;
  logic [CountW-1:0] drop_count;
  logic flat;
  logic [PowerW-1:0] ref_power;
  logic [PowerW-1:0] fb_power;

  // Commands
  if (NumChains < (1 << ChainIdxW)) begin : g_chain_limit
    assign chain_request = (cap_chain > LastChain) ? '0 : cap_chain;
  end else begin : g_chain_full
    assign chain_request = cap_chain;
  end
  assign start_accept = state_q == StIdle && cap_start;
  assign chain_switch = start_accept && chain_request != obs_sel;
  assign alloc_take = state_q == StAlloc && alloc_ok;
  assign last_pair = pair_count_q == ((PairCountW'(11'd1024) << len_q) - PairCountW'(1'b1));
  assign levels_empty = ref_level == '0 && fb_level == '0;
  assign kill = take_s1 && ref_s1.marker;
  assign finish = state_q == StFlush && !kill && flush_count_q >= FlushCycles && levels_empty;
  assign discard_end = state_q == StDiscard && levels_empty;

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      StIdle: begin
        if (cap_start) begin
          state_next = (chain_switch && obs_cfg.settle != '0) ? StSettle : StAlloc;
        end
      end
      StSettle: begin
        if (settle_q == 12'd1) begin
          state_next = StAlloc;
        end
      end
      StAlloc: begin
        state_next = alloc_ok ? StRun : StIdle;
      end
      StRun: begin
        if (kill) begin
          state_next = StDiscard;
        end else if (last_pair) begin
          state_next = StFlush;
        end
      end
      StFlush: begin
        if (kill) begin
          state_next = StDiscard;
        end else if (finish) begin
          state_next = StIdle;
        end
      end
      StDiscard: begin
        if (discard_end) begin
          state_next = StAlloc;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      obs_sel <= '0;
      settle_q <= '0;
      pair_count_q <= '0;
      flush_count_q <= '0;
      slot_q <= '0;
      len_q <= '0;
      flat_len_q <= '0;
      sat_limit_q <= '0;
      drop_limit_q <= '0;
      ratio_lo_q <= '0;
      ratio_hi_q <= '0;
    end else begin
      state_q <= state_next;
      if (chain_switch) begin
        obs_sel <= chain_request;
      end
      if (start_accept) begin
        settle_q <= obs_cfg.settle;
      end else if (state_q == StSettle) begin
        settle_q <= settle_q - 12'd1;
      end
      if (alloc_take) begin
        slot_q <= alloc_slot;
        len_q <= (eff_len > 2'd2) ? 2'd2 : eff_len;
        flat_len_q <= obs_cfg.flat_len;
        sat_limit_q <= obs_cfg.sat_limit;
        drop_limit_q <= obs_cfg.drop_limit;
        ratio_lo_q <= obs_cfg.ratio_lo;
        ratio_hi_q <= obs_cfg.ratio_hi;
      end
      pair_count_q <= (state_q == StRun) ? pair_count_q + PairCountW'(1'b1) : '0;
      if (state_q != StFlush) begin
        flush_count_q <= '0;
      end else if (flush_count_q != '1) begin
        flush_count_q <= flush_count_q + FlushW'(1'b1);
      end
    end
  end

  // Stage 1
  always_ff @(posedge clk) begin
    fb_s1 <= fb_data;
    ref_s1 <= ref_pairs[obs_sel];
    dc_shift_s1 <= obs_cfg.dc_shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_valid_s1 <= 1'b0;
      take_s1 <= 1'b0;
      dc_update_s1 <= 1'b0;
      dc_clear_s1 <= 1'b0;
    end else begin
      fb_valid_s1 <= fb_valid;
      take_s1 <= state_q == StRun && !kill;
      dc_update_s1 <= fb_valid && state_q != StSettle;
      dc_clear_s1 <= chain_switch;
    end
  end

  // Stage 2
  mtp_obs_dc u_dc_i (
      .clk   (clk),
      .rst_n (rst_n),
      .x0    (fb_s1.s0.i),
      .x1    (fb_s1.s1.i),
      .shift (dc_shift_s1),
      .update(dc_update_s1),
      .clear (dc_clear_s1),
      .y0    (y0_i),
      .y1    (y1_i)
  );

  mtp_obs_dc u_dc_q (
      .clk   (clk),
      .rst_n (rst_n),
      .x0    (fb_s1.s0.q),
      .x1    (fb_s1.s1.q),
      .shift (dc_shift_s1),
      .update(dc_update_s1),
      .clear (dc_clear_s1),
      .y0    (y0_q),
      .y1    (y1_q)
  );

  mtp_obs_screen u_screen (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (alloc_take),
      .valid     (take_s1),
      .pair      (fb_s1),
      .pair_valid(fb_valid_s1),
      .flat_len  (flat_len_q),
      .sat0      (sat0_s2),
      .sat1      (sat1_s2),
      .sat_count (sat_count),
      .drop_count(drop_count),
      .flat      (flat)
  );

  always_ff @(posedge clk) begin
    ref_s2  <= ref_s1.p;
    ref_s3  <= ref_s2;
    sat0_s3 <= sat0_s2;
    sat1_s3 <= sat1_s2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s2 <= 1'b0;
      take_s3 <= 1'b0;
      fb_valid_s2 <= 1'b0;
      fb_valid_s3 <= 1'b0;
    end else begin
      take_s2 <= take_s1 && !kill;
      take_s3 <= take_s2 && !kill;
      fb_valid_s2 <= fb_valid_s1;
      fb_valid_s3 <= fb_valid_s2;
    end
  end

  // Stage 3: feedback samples with marks
  always_comb begin
    fb_word_pair  = '0;
    fb_power_pair = '0;
    if (fb_valid_s3) begin
      fb_power_pair.s0.i = $signed({y0_i, MarkW'(1'b0)});
      fb_power_pair.s0.q = $signed({y0_q, MarkW'(1'b0)});
      fb_power_pair.s1.i = $signed({y1_i, MarkW'(1'b0)});
      fb_power_pair.s1.q = $signed({y1_q, MarkW'(1'b0)});
      fb_word_pair = fb_power_pair;
      fb_word_pair.s0.i = $signed({y0_i, 1'b0, sat0_s3});
      fb_word_pair.s1.i = $signed({y1_i, 1'b0, sat1_s3});
    end else begin
      fb_word_pair.s0.i = DropMark;
      fb_word_pair.s1.i = DropMark;
    end
  end

  mtp_obs_power u_ref_power (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(alloc_take),
      .valid(take_s3),
      .pair (ref_s3),
      .power(ref_power)
  );

  mtp_obs_power u_fb_power (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(alloc_take),
      .valid(take_s3),
      .pair (fb_power_pair),
      .power(fb_power)
  );

  // Packing
  assign word_base = CapAddrW'({slot_q, 8'd0}) << len_q;
  assign word_addr = word_base + word_count_q;
  assign push_next = take_s3 && !kill && pack_pos_q == 2'd3;

  always_ff @(posedge clk) begin
    if (take_s3) begin
      ref_pack_q[pack_pos_q[1:0]] <= ref_s3;
      fb_pack_q[pack_pos_q[1:0]]  <= fb_word_pair;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_pos_q   <= '0;
      word_count_q <= '0;
    end else if (alloc_take) begin
      pack_pos_q   <= '0;
      word_count_q <= '0;
    end else if (take_s3) begin
      pack_pos_q <= pack_pos_q + 2'd1;
      if (push_next) begin
        word_count_q <= word_count_q + WordCountW'(1'b1);
      end
    end
  end

  // Writer ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_push_valid <= 1'b0;
      fb_push_valid  <= 1'b0;
    end else begin
      ref_push_valid <= push_next;
      fb_push_valid  <= push_next;
    end
  end

  always_ff @(posedge clk) begin
    if (push_next) begin
      ref_push.write <= 1'b1;
      ref_push.addr  <= word_addr;
      ref_push.wdata <= {ref_s3, ref_pack_q[2], ref_pack_q[1], ref_pack_q[0]};
      fb_push.write  <= 1'b1;
      fb_push.addr   <= FbRegion + word_addr;
      fb_push.wdata  <= {fb_word_pair, fb_pack_q[2], fb_pack_q[1], fb_pack_q[0]};
    end
  end

  // Ratio window, six clocks behind the final power sums
  mtp_obs_ratio u_ratio (
      .clk      (clk),
      .ratio_lo (ratio_lo_q),
      .ratio_hi (ratio_hi_q),
      .ref_power(ref_power),
      .fb_power (fb_power),
      .pass     (ratio_pass)
  );

  // Outcome
  assign screen_fail = sat_count > sat_limit_q || drop_count > drop_limit_q || flat || !ratio_pass;

  assign alloc_valid = state_q == StAlloc;
  assign cap_end_valid = finish || discard_end;
  assign cap_end_slot = slot_q;
  assign cap_end_keep = finish;

  assign cap_busy = state_q != StIdle;
  assign cap_done = finish;
  assign cap_fail = (finish && screen_fail) || (state_q == StAlloc && !alloc_ok);
  assign cap_discard = discard_end;
  assign cap_slot = (finish || discard_end) ? slot_q : '0;
  assign cap_sat_count = finish ? sat_count : '0;
  assign cap_drop_count = finish ? drop_count : '0;
  assign cap_ref_power = finish ? ref_power : '0;
  assign cap_fb_power = finish ? fb_power : '0;
  assign cap_flat = finish && flat;

`ifndef SYNTHESIS
  logic [WordCountW-1:0] words_expected;
  assign words_expected = WordCountW'(9'd256) << len_q;

  a_ref_push_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ref_push_valid |-> !$past(
      ref_push_valid, 1
  ) && !$past(
      ref_push_valid, 2
  ) && !$past(
      ref_push_valid, 3
  ));

  a_fb_push_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) fb_push_valid |-> !$past(
      fb_push_valid, 1
  ) && !$past(
      fb_push_valid, 2
  ) && !$past(
      fb_push_valid, 3
  ));

  a_push_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_push_valid || fb_push_valid) |-> state_q == StRun || state_q == StFlush);

  a_marker_discard :
  assert property (@(posedge clk) disable iff (!rst_n) kill |=> state_q == StDiscard);

  a_discard_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_discard |-> cap_end_valid && !cap_end_keep && !cap_done);

  a_obs_sel_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cap_busy && $past(
      cap_busy
  ) |-> $stable(
      obs_sel
  ));

  a_words_complete :
  assert property (@(posedge clk) disable iff (!rst_n) cap_done |-> word_count_q == words_expected);

  a_end_empty :
  assert property (@(posedge clk) disable iff (!rst_n) cap_end_valid |-> levels_empty);
`endif

endmodule
