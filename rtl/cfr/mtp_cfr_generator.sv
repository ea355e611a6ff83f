// One cancellation pulse generator of a CFR stage. An allocated pulse waits
// Lead clocks, then plays one tap per clock for 255 clocks as the complex
// round(c * P[t], 15), three clocks after the tap is selected. Pulse rows come
// from the shared read port in the clocks whose slot equals Index, through a
// two-row queue in front of the current row. Row 0 comes from the stage's copy
// when that copy was valid at allocation.
module mtp_cfr_generator
  import mtp_pkg::*;
#(
    parameter int unsigned Index = 0,
    parameter int unsigned Lead  = 25,
    parameter int unsigned RdLag = 2
) (
    input  logic                        clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [          2:0] slot,
    input  logic                        alloc,
    input  logic                        alloc_bank,
    input  logic                        alloc_hit,
    input  mtp_iq_t                     alloc_scale,
    output logic                        free,
    input  logic        [PulseRowW-1:0] row0_copy  [2],
    output logic                        rd_req,
    output logic                        rd_bank,
    output logic        [          4:0] rd_row,
    input  logic        [PulseRowW-1:0] rd_data,
    output logic signed [         17:0] out_i,
    output logic signed [         17:0] out_q,
    output logic        [          1:0] bank_use
);

  localparam int unsigned LastTap = PulseTaps - 1;
  localparam int unsigned TapW = 8;
  localparam int unsigned PhaseW = 6;
  localparam int unsigned ProductW = 2 * SampleW;
  localparam int unsigned SumW = ProductW + 1;
  localparam int unsigned OutW = SumW - 15;

  localparam logic [TapW-1:0] FreeTap = TapW'(PulseTaps - Lead);
  localparam logic signed [PhaseW-1:0] FirstPhase = -PhaseW'(Lead - 1);

  if (Lead < RdLag + 10 || Lead > 30) begin : g_lead_check
    $error("mtp_cfr_generator: Lead must leave room for the row-0 read and fit the phase counter");
  end

  // Pending pulse
  logic                     pend_q;
  logic signed [PhaseW-1:0] pend_phase_q;
  logic                     pend_bank_q;
  logic                     pend_hit_q;
  mtp_iq_t                  pend_scale_q;
  logic                     starting;

  // Playing pulse
  logic                     play_q;
  logic        [  TapW-1:0] tap_q;
  logic                     play_bank_q;
  mtp_iq_t                  play_scale_q;

  assign starting = pend_q && pend_phase_q == -PhaseW'(1);
  assign free = !pend_q && (!play_q || tap_q >= FreeTap);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q       <= 1'b0;
      pend_phase_q <= '0;
      pend_bank_q  <= 1'b0;
      pend_hit_q   <= 1'b0;
      play_q       <= 1'b0;
      tap_q        <= '0;
      play_bank_q  <= 1'b0;
    end else begin
      if (alloc) begin
        pend_q       <= 1'b1;
        pend_phase_q <= FirstPhase;
        pend_bank_q  <= alloc_bank;
        pend_hit_q   <= alloc_hit;
      end else if (starting) begin
        pend_q <= 1'b0;
      end else if (pend_q) begin
        pend_phase_q <= pend_phase_q + 1'b1;
      end

      if (starting) begin
        play_q      <= 1'b1;
        tap_q       <= '0;
        play_bank_q <= pend_bank_q;
      end else if (play_q) begin
        play_q <= tap_q != TapW'(LastTap);
        tap_q  <= tap_q + 1'b1;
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
  // that takes row 0 from the stage's copy fetches rows 1 to 31 only.
  logic             fetch_q;
  logic [      4:0] fetch_row_q;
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
      fetch_bank_q <= 1'b0;
      pend_fetch_q <= 1'b0;
      capture_q    <= '0;
    end else begin
      capture_q <= {capture_q[RdLag-2:0], rd_req};
      if (list_start) begin
        fetch_q      <= 1'b1;
        fetch_row_q  <= pend_hit_q ? 5'd1 : 5'd0;
        fetch_bank_q <= pend_bank_q;
      end else if (rd_req) begin
        fetch_q     <= fetch_row_q != 5'(PulseRows - 1);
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
  logic                 push;
  logic                 pop;
  logic [PulseRowW-1:0] queue_q   [2];
  logic [PulseRowW-1:0] row_cur_q;

  assign push = capture_q[RdLag-1];
  assign pop  = (starting && !pend_hit_q) || (play_q && tap_q[2:0] == 3'd7);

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
    if (starting && pend_hit_q) begin
      row_cur_q <= row0_copy[pend_bank_q];
    end else if (pop) begin
      row_cur_q <= queue_q[0];
    end
  end

  // Complex multiply
  mtp_iq_t tap;
  logic signed [ProductW-1:0] prod_ii_q;
  logic signed [ProductW-1:0] prod_qq_q;
  logic signed [ProductW-1:0] prod_iq_q;
  logic signed [ProductW-1:0] prod_qi_q;

  assign tap = row_cur_q[32*tap_q[2:0]+:32];

  always_ff @(posedge clk) begin
    if (play_q) begin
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

  assign bank_use[0] = (pend_q && !pend_bank_q) || (play_q && !play_bank_q);
  assign bank_use[1] = (pend_q && pend_bank_q) || (play_q && play_bank_q);

`ifndef SYNTHESIS
  // A new pulse starts no earlier than the clock after the last tap of the previous one
  a_start_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) starting |-> !play_q || tap_q == TapW'(LastTap));

  // A pulse needs a row every 8 clocks and gets a slot every 8 clocks, so the
  // queue runs dry only after seven back-to-back pulses that all fetch their own
  // row 0. The stage keeps bank switches too far apart for two of them in a row.
  a_row_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> queue_count_q != '0);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> pop || queue_count_q != 2'd2);

  // Bank of each pulse
  a_pend_bank_kept :
  assert property (@(posedge clk) disable iff (!rst_n) pend_q && !starting |=> pend_q && $stable(
      pend_bank_q
  ));

  a_play_bank_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      play_q && tap_q != TapW'(LastTap) |=> play_q && $stable(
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
