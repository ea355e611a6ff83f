// One cancellation pulse generator of a CFR stage. An allocated pulse waits
// Lead clocks, then steps through whole rows of its bank from index i0 to i1,
// one index per clock, and plays round(c * P[i], 15) three clocks after the index
// is selected, or zero outside 127 - L to 127 + L. Rows come from the shared read
// port in the clocks whose slot equals Index, through a two-row queue. In the
// partner of a wide pair a lane-1 pulse starts with one idle clock.
module mtp_cfr_generator
  import mtp_pkg::*;
#(
    parameter int unsigned Index   = 0,
    parameter int unsigned Lead    = 23,
    parameter int unsigned RdLag   = 2,
    parameter bit          Partner = 1'b0
) (
    input  logic                         clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [           2:0] slot,
    input  logic                         alloc,
    input  logic                         alloc_lane,
    input  logic                         alloc_bank,
    input  logic        [PulseHalfW-1:0] alloc_length,
    input  logic                         alloc_hit,
    input  mtp_iq_t                      alloc_scale,
    output logic                         free,
    input  logic        [ PulseRowW-1:0] row0_copy   [2],
    output logic                         rd_req,
    output logic                         rd_bank,
    output logic        [           4:0] rd_row,
    input  logic        [ PulseRowW-1:0] rd_data,
    output logic signed [          17:0] out_i,
    output logic signed [          17:0] out_q,
    output logic                         out_cross,
    output logic        [           1:0] bank_use
);

  localparam int unsigned LastIndex = PulseTaps - 1;
  localparam int unsigned TapW = 8;
  localparam int unsigned RowW = 5;
  localparam int unsigned PhaseW = 6;
  localparam int unsigned ProductW = 2 * SampleW;
  localparam int unsigned SumW = ProductW + 1;
  localparam int unsigned OutW = SumW - 15;

  localparam logic signed [PhaseW-1:0] FirstPhase = -PhaseW'(Lead - 1);

  if (Lead < RdLag + 10 || Lead > 30) begin : g_lead_check
    $error("mtp_cfr_generator: Lead must leave room for the first rows and fit the phase counter");
  end

  // Pending pulse
  logic                         pend_q;
  logic signed [    PhaseW-1:0] pend_phase_q;
  logic                         pend_lane_q;
  logic                         pend_bank_q;
  logic        [PulseHalfW-1:0] pend_length_q;
  logic                         pend_hit_q;
  mtp_iq_t                      pend_scale_q;
  logic                         starting;

  // Index range of the pending pulse
  logic        [PulseHalfW-1:0] below;
  logic        [  PulseHalfW:0] above;
  logic        [      RowW-1:0] first_row;
  logic        [      RowW-1:0] last_row;
  logic        [      TapW-1:0] first_index;
  logic        [      TapW-1:0] last_index;

  assign below       = PulseHalfW'(PulseCentre) - pend_length_q;
  assign above       = (PulseHalfW + 1)'(PulseCentre) + (PulseHalfW + 1)'(pend_length_q);
  assign first_row   = RowW'(below[PulseHalfW-1:3]);
  assign last_row    = RowW'(above[PulseHalfW:3]);
  assign first_index = {first_row, 3'b000};
  assign last_index  = last_row == RowW'(PulseRows - 1) ? TapW'(LastIndex) : {last_row, 3'b111};

  // Playing pulse
  logic               play_q;
  logic               lag_q;
  logic    [TapW-1:0] tap_q;
  logic    [TapW-1:0] play_last_q;
  logic    [TapW-1:0] play_low_q;
  logic    [TapW-1:0] play_high_q;
  logic               play_cross_q;
  logic               play_bank_q;
  logic               play_hit_q;
  mtp_iq_t            play_scale_q;
  logic    [TapW-1:0] left_q;
  logic               shift;

  // The partner plays a lane-1 pulse one clock after the lead
  assign shift    = Partner && pend_lane_q;
  assign starting = pend_q && pend_phase_q == -PhaseW'(1);
  assign free     = !pend_q && left_q < TapW'(Lead);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q        <= 1'b0;
      pend_phase_q  <= '0;
      pend_lane_q   <= 1'b0;
      pend_bank_q   <= 1'b0;
      pend_length_q <= '0;
      pend_hit_q    <= 1'b0;
      play_q        <= 1'b0;
      lag_q         <= 1'b0;
      tap_q         <= '0;
      play_last_q   <= '0;
      play_low_q    <= '0;
      play_high_q   <= '0;
      play_cross_q  <= 1'b0;
      play_bank_q   <= 1'b0;
      play_hit_q    <= 1'b0;
      left_q        <= '0;
    end else begin
      if (alloc) begin
        pend_q        <= 1'b1;
        pend_phase_q  <= FirstPhase;
        pend_lane_q   <= alloc_lane;
        pend_bank_q   <= alloc_bank;
        pend_length_q <= alloc_length;
        pend_hit_q    <= alloc_hit;
      end else if (starting) begin
        pend_q <= 1'b0;
      end else if (pend_q) begin
        pend_phase_q <= pend_phase_q + 1'b1;
      end

      if (starting) begin
        play_q       <= 1'b1;
        lag_q        <= shift;
        tap_q        <= first_index;
        play_last_q  <= last_index;
        play_low_q   <= TapW'(below);
        play_high_q  <= above;
        play_cross_q <= pend_lane_q;
        play_bank_q  <= pend_bank_q;
        play_hit_q   <= pend_hit_q;
        left_q       <= last_index - first_index + TapW'(pend_lane_q);
      end else begin
        if (lag_q) begin
          lag_q <= 1'b0;
        end else if (play_q) begin
          play_q <= tap_q != play_last_q;
          tap_q  <= tap_q + 1'b1;
        end
        if (left_q != '0) begin
          left_q <= left_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      pend_scale_q <= alloc_scale;
    end
    if (starting) begin
      play_scale_q <= pend_scale_q;
    end
  end

  // Row fetch
  // Rows are fetched in playing order, first those of the playing pulse and then
  // those of the pending one, as early as the two-row queue allows. A pulse
  // that takes row 0 from the stage's copy starts its fetch at row 1.
  logic             fetch_q;
  logic [ RowW-1:0] fetch_row_q;
  logic [ RowW-1:0] fetch_last_q;
  logic             fetch_bank_q;
  logic             pend_fetch_q;
  logic             list_start;
  logic [      1:0] queue_count_q;
  logic [RdLag-1:0] capture_q;

  assign list_start = pend_q && !pend_fetch_q && !fetch_q;
  assign rd_req = fetch_q && slot == 3'(Index) && 32'(queue_count_q) + 32'(|capture_q) < 2;
  assign rd_bank = fetch_bank_q;
  assign rd_row = fetch_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q      <= 1'b0;
      fetch_row_q  <= '0;
      fetch_last_q <= '0;
      fetch_bank_q <= 1'b0;
      pend_fetch_q <= 1'b0;
      capture_q    <= '0;
    end else begin
      capture_q <= {capture_q[RdLag-2:0], rd_req};
      if (list_start) begin
        fetch_q      <= 1'b1;
        fetch_row_q  <= pend_hit_q ? 5'd1 : first_row;
        fetch_last_q <= last_row;
        fetch_bank_q <= pend_bank_q;
      end else if (rd_req) begin
        fetch_q     <= fetch_row_q != fetch_last_q;
        fetch_row_q <= fetch_row_q + 1'b1;
      end
      if (alloc) begin
        pend_fetch_q <= 1'b0;
      end else if (list_start) begin
        pend_fetch_q <= 1'b1;
      end
    end
  end

  // Row queue
  // The first row goes in as the pulse starts, or in the idle clock of a shifted one.
  logic                 push;
  logic                 pop;
  logic                 first_load;
  logic                 first_hit;
  logic                 first_bank;
  logic [PulseRowW-1:0] queue_q    [2];
  logic [PulseRowW-1:0] row_cur_q;

  assign first_load = (starting && !shift) || lag_q;
  assign first_hit = lag_q ? play_hit_q : pend_hit_q;
  assign first_bank = lag_q ? play_bank_q : pend_bank_q;
  assign push = capture_q[RdLag-1];
  assign pop        = (first_load && !first_hit) ||
      (play_q && !lag_q && tap_q[2:0] == 3'd7 && tap_q != play_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (push && !pop) begin
      queue_count_q <= queue_count_q + 1'b1;
    end else if (pop && !push && queue_count_q != '0) begin
      queue_count_q <= queue_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      queue_q[0] <= queue_count_q == 2'd2 ? queue_q[1] : rd_data;
      queue_q[1] <= rd_data;
    end else if (push) begin
      queue_q[queue_count_q[0]] <= rd_data;
    end
    if (first_load && first_hit) begin
      row_cur_q <= row0_copy[first_bank];
    end else if (pop) begin
      row_cur_q <= queue_q[0];
    end
  end

  // Complex multiply
  mtp_iq_t tap;
  logic    sounding;
  logic signed [ProductW-1:0] prod_ii_q;
  logic signed [ProductW-1:0] prod_qq_q;
  logic signed [ProductW-1:0] prod_iq_q;
  logic signed [ProductW-1:0] prod_qi_q;
  logic [1:0] cross_q;

  assign tap      = row_cur_q[32*tap_q[2:0]+:32];
  assign sounding = play_q && !lag_q && tap_q >= play_low_q && tap_q <= play_high_q;

  always_ff @(posedge clk) begin
    if (sounding) begin
      prod_ii_q <= play_scale_q.i * tap.i;
      prod_qq_q <= play_scale_q.q * tap.q;
      prod_iq_q <= play_scale_q.i * tap.q;
      prod_qi_q <= play_scale_q.q * tap.i;
    end else begin
      prod_ii_q <= '0;
      prod_qq_q <= '0;
      prod_iq_q <= '0;
      prod_qi_q <= '0;
    end
  end

  // Sum and round
  logic signed [SumW-1:0] sum_i_q;
  logic signed [SumW-1:0] sum_q_q;

  always_ff @(posedge clk) begin
    sum_i_q <= SumW'(prod_ii_q) - SumW'(prod_qq_q);
    sum_q_q <= SumW'(prod_iq_q) + SumW'(prod_qi_q);
    out_i   <= OutW'((sum_i_q + SumW'(1 << 14)) >>> 15);
    out_q   <= OutW'((sum_q_q + SumW'(1 << 14)) >>> 15);
  end

  // Lane of each output, a lane-1 pulse goes to the other half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_q   <= '0;
      out_cross <= 1'b0;
    end else begin
      cross_q   <= {cross_q[0], play_cross_q};
      out_cross <= cross_q[1];
    end
  end

  assign bank_use[0] = (pend_q && !pend_bank_q) || (play_q && !play_bank_q);
  assign bank_use[1] = (pend_q && pend_bank_q) || (play_q && play_bank_q);

`ifndef SYNTHESIS
  // A new pulse starts no earlier than the clock after the last index of the previous one
  a_start_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      starting |-> !play_q || (!lag_q && tap_q == play_last_q));

  // A pulse plays one row per eight clocks and gets a slot every eight clocks, and a
  // pulse from row 0 takes that row from the copy, so the queue never runs dry.
  a_row_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> queue_count_q != '0);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> pop || queue_count_q != 2'd2);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free);

  a_hit_from_row0 :
  assert property (@(posedge clk) disable iff (!rst_n) alloc && alloc_hit |->
      alloc_length >= PulseHalfW'(PulseCentre - 7));

  // Bank of each pulse
  a_pend_bank_kept :
  assert property (@(posedge clk) disable iff (!rst_n) pend_q && !starting |=> pend_q && $stable(
      pend_bank_q
  ));

  a_play_bank_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      play_q && (lag_q || tap_q != play_last_q) |=> play_q && $stable(
      play_bank_q
  ));

  // Rows are requested for the pulse being fetched and read while it is still held
  a_request_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req |-> ((pend_q && pend_fetch_q) ? rd_bank == pend_bank_q :
          play_q && rd_bank == play_bank_q));

  a_read_still_held :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req |=> bank_use[$past(rd_bank)]);
`endif

endmodule
