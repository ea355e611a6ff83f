// One CFR cancellation stage. The main path is a delay line in a 1R1W RAM that
// holds two samples per word, followed by the subtraction of the generator sum,
// for exactly Depth clocks. The peak engine qualifies and scales peaks, which
// wait in a short queue until they are due and then take the lowest-numbered
// free generator, which plays the pulse so that index i meets sample
// n - 127 + i at the subtraction.
module mtp_cfr_stage
  import mtp_pkg::*;
  import mtp_cfr_pkg::*;
#(
    parameter int unsigned Index      = 0,
    parameter int unsigned Depth      = LatCfrStage,
    parameter bit          Partner    = 1'b0,
    parameter int unsigned QueueDepth = 16
) (
    input  logic                                clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  mtp_tx_sample_t                      din,
    // Only the stage count, this stage's own slice and the pulse bank are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mtp_cfr_cfg_t                        cfr_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                wide,
    output mtp_tx_sample_t                      dout,
    output logic                                miss_event,
    output logic                                pulse_rd_valid,
    output logic                                pulse_rd_bank,
    output logic                [          4:0] pulse_rd_row,
    input  logic                [PulseRowW-1:0] pulse_rd_data,
    output logic                                fill_valid,
    output logic                                fill_bank,
    input  logic                [PulseRowW-1:0] fill_data,
    output logic                [          1:0] pulse_bank_busy,
    output mtp_cfr_stage_link_t                 link_out,
    input  mtp_cfr_stage_link_t                 link_in
);

  localparam int unsigned Generators = CfrGenerators;
  localparam int unsigned OutStages = 2;
  localparam int unsigned MainDelay = Depth - OutStages;
  localparam int unsigned PeakLatency = 32;
  localparam int unsigned GenLatency = 3;
  localparam int unsigned TreeLatency = 5;
  localparam int unsigned CentreTap = PulseCentre;

  // Tap 0 of the peak at n is selected in clock n + StartOffset and its sum
  // reaches the subtraction with sample n - 127.
  localparam int unsigned StartOffset = MainDelay - CentreTap - GenLatency - TreeLatency;
  localparam int unsigned Lead = StartOffset - PeakLatency;
  localparam int unsigned RdLag = 2;

  localparam int unsigned GenW = 18;
  localparam int unsigned SumW = CfrSumW;
  localparam int unsigned TotalW = SumW + 1;
  localparam int unsigned DiffW = TotalW + 1;

  localparam int unsigned RamWords = 128;
  localparam int unsigned AddrW = $clog2(RamWords);

  // A sample taken on an even clock is read back MainDelay - 2 clocks later,
  // from the word written one clock after it. By then that word is ReadLag
  // words behind the write address.
  localparam int unsigned ReadLag = MainDelay / 2 - 1;

  if (MainDelay % 2 != 0 || MainDelay < 4 || ReadLag >= RamWords) begin : g_depth_check
    $error("mtp_cfr_stage: Depth must be even and fit the delay RAM");
  end

  // Held configuration
  logic                                     enable_q;
  mtp_cfr_stage_cfg_t                       stage_cfg_q;
  logic                                     pulse_bank_q;
  logic               [1:0][PulseHalfW-1:0] pulse_half_q;
  logic                                     wide_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wide_q       <= 1'b0;
      enable_q     <= 1'b0;
      stage_cfg_q  <= '0;
      pulse_bank_q <= 1'b0;
      pulse_half_q <= '0;
    end else if (din.marker) begin
      wide_q       <= wide;
      enable_q     <= 32'(cfr_cfg.stages) > Index;
      stage_cfg_q  <= cfr_cfg.stage[Index];
      pulse_bank_q <= cfr_cfg.pulse_bank;
      pulse_half_q <= cfr_cfg.pulse_half;
    end
  end

  // Word phase and write address
  logic             odd_q;
  logic [AddrW-1:0] wr_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odd_q     <= 1'b0;
      wr_addr_q <= '0;
    end else begin
      odd_q <= !odd_q;
      if (odd_q) begin
        wr_addr_q <= wr_addr_q + 1'b1;
      end
    end
  end

  // Main-path delay RAM
  mtp_iq_t   early_q;
  mtp_pair_t wr_word;
  mtp_pair_t rd_word;
  mtp_iq_t   delayed_q;

  assign wr_word.s0 = early_q;
  assign wr_word.s1 = din.s;

  mtp_ram_1r1w #(
      .Width(64),
      .Depth(RamWords)
  ) u_delay_ram (
      .clk    (clk),
      .wr_en  (odd_q),
      .wr_addr(wr_addr_q),
      .wr_data(wr_word),
      .rd_en  (!odd_q),
      .rd_addr(wr_addr_q - AddrW'(ReadLag)),
      .rd_data(rd_word)
  );

  always_ff @(posedge clk) begin
    if (!odd_q) begin
      early_q <= din.s;
    end
    delayed_q <= odd_q ? rd_word.s0 : rd_word.s1;
  end

  // Marker
  logic marker_out;

  mtp_cfr_marker #(
      .Depth(Depth)
  ) u_marker (
      .clk       (clk),
      .rst_n     (rst_n),
      .marker_in (din.marker),
      .marker_out(marker_out)
  );

  // Settings of the input sample
  // The marker sample already takes the new configuration.
  logic                                enable_now;
  mtp_cfr_stage_cfg_t                  stage_cfg_now;
  logic                                bank_now;
  logic               [PulseHalfW-1:0] length_now;
  logic                                wide_now;

  assign enable_now = din.marker ? 32'(cfr_cfg.stages) > Index : enable_q;
  assign stage_cfg_now = din.marker ? cfr_cfg.stage[Index] : stage_cfg_q;
  assign bank_now = din.marker ? cfr_cfg.pulse_bank : pulse_bank_q;
  assign wide_now = din.marker ? wide : wide_q;
  assign length_now    = din.marker ? cfr_cfg.pulse_half[cfr_cfg.pulse_bank] :
      pulse_half_q[pulse_bank_q];

  // Peak engine
  logic                     peak;
  logic                     peak_lane;
  logic                     peak_wide;
  logic                     peak_bank;
  logic    [PulseHalfW-1:0] peak_length;
  mtp_iq_t                  peak_scale;

  mtp_cfr_peak #(
      .Latency(PeakLatency),
      .Partner(Partner)
  ) u_peak (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample      (din.s),
      .enable      (enable_now),
      .wide        (wide_now),
      .threshold   (stage_cfg_now.threshold),
      .win_half    (stage_cfg_now.win_half),
      .bank        (bank_now),
      .length      (length_now),
      .peak        (peak),
      .peak_lane   (peak_lane),
      .peak_bank   (peak_bank),
      .peak_length (peak_length),
      .decided_wide(peak_wide),
      .scale       (peak_scale),
      .power_out   (link_out.power),
      .power_in    (link_in.power),
      .scale_out   (link_out.scale),
      .scale_in    (link_in.scale)
  );

  // Read slot
  logic [2:0] slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  // Row-0 copy state and generator read requests, used from here on
  logic    [           1:0] row0_valid_q;
  logic    [Generators-1:0] gen_rd_req;
  logic    [Generators-1:0] gen_rd_bank;

  // Peak queue and allocation
  logic    [Generators-1:0] gen_free;
  logic    [Generators-1:0] alloc;
  logic                     alloc_lane;
  logic                     alloc_bank;
  logic    [PulseHalfW-1:0] alloc_length;
  mtp_iq_t                  alloc_scale;
  logic                     alloc_hit;
  logic                     queue_miss;
  logic    [           1:0] queue_bank;

  mtp_cfr_queue #(
      .Depth(QueueDepth)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (peak),
      .push_lane   (peak_lane),
      .push_bank   (peak_bank),
      .push_length (peak_length),
      .push_scale  (peak_scale),
      .gen_free    (gen_free),
      .alloc       (alloc),
      .alloc_lane  (alloc_lane),
      .alloc_bank  (alloc_bank),
      .alloc_length(alloc_length),
      .alloc_scale (alloc_scale),
      .miss        (queue_miss),
      .bank_held   (queue_bank)
  );

  // Only a pulse that starts at index 0 can take row 0 from the copy
  assign alloc_hit = row0_valid_q[alloc_bank] && alloc_length >= PulseHalfW'(PulseCentre - 7);

  // In wide mode both halves see every miss and only the lead raises it
  logic miss_wide_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_wide_q <= 1'b0;
    end else begin
      miss_wide_q <= peak_wide;
    end
  end

  assign miss_event = queue_miss && !(Partner && miss_wide_q);

  // Allocation seen by the other half, for the lockstep check
  logic [Generators-1:0] alloc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= '0;
    end else begin
      alloc_q <= alloc;
    end
  end

  assign link_out.alloc = alloc_q;

  // Bank use
  // A bank stays busy while a sample that selects it is in the peak engine, so
  // its peak can still start a pulse from it.
  localparam int unsigned EngineW = $clog2(PeakLatency + 1);

  logic [EngineW-1:0] engine_count_q[2];
  logic [1:0] gen_bank_use[Generators];
  logic [1:0] any_gen_use;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_count_q[0] <= '0;
      engine_count_q[1] <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (bank_now == 1'(b)) begin
          engine_count_q[b] <= EngineW'(PeakLatency);
        end else if (engine_count_q[b] != '0) begin
          engine_count_q[b] <= engine_count_q[b] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    any_gen_use = '0;
    for (int g = 0; g < Generators; g++) begin
      any_gen_use = any_gen_use | gen_bank_use[g];
    end
    for (int b = 0; b < 2; b++) begin
      pulse_bank_busy[b] = any_gen_use[b] || bank_now == 1'(b) || engine_count_q[b] != '0 ||
          queue_bank[b];
    end
  end

  // Row-0 copy
  // A pulse from row 0 takes that row from this copy, so it reads at most 31 rows
  // in 255 clocks. The copy is dropped whenever its bank is idle, because only
  // then can an import rewrite it, and it is filled again through the bank's own
  // macro as soon as the bank applies to the input.
  logic [PulseRowW-1:0] row0_copy_q[2];
  logic row0_bank_q;
  logic row0_fill_q;
  logic fill_capture_q;
  logic fill_bank_q;
  logic fill_wanted;
  logic next_read_here;

  assign next_read_here = gen_rd_req[slot_q] && gen_rd_bank[slot_q] == bank_now;
  assign fill_wanted    = !row0_valid_q[bank_now] && !fill_valid && !fill_capture_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row0_fill_q    <= 1'b0;
      row0_bank_q    <= 1'b0;
      row0_valid_q   <= '0;
      fill_valid     <= 1'b0;
      fill_bank      <= 1'b0;
      fill_capture_q <= 1'b0;
    end else begin
      row0_fill_q    <= pulse_rd_valid && pulse_rd_row == '0;
      row0_bank_q    <= pulse_rd_bank;
      fill_valid     <= fill_wanted && !next_read_here;
      fill_bank      <= bank_now;
      fill_capture_q <= fill_valid;
      for (int b = 0; b < 2; b++) begin
        if (!pulse_bank_busy[b]) begin
          row0_valid_q[b] <= 1'b0;
        end else if ((row0_fill_q && row0_bank_q == 1'(b)) ||
                     (fill_capture_q && fill_bank_q == 1'(b))) begin
          row0_valid_q[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_bank_q <= 1'b0;
    end else if (fill_valid) begin
      fill_bank_q <= fill_bank;
    end
  end

  always_ff @(posedge clk) begin
    // A fill and a read of row 0 can land in the same clock, from different banks
    if (row0_fill_q) begin
      row0_copy_q[row0_bank_q] <= pulse_rd_data;
    end
    if (fill_capture_q) begin
      row0_copy_q[fill_bank_q] <= fill_data;
    end
  end

  // Generators
  logic [4:0] gen_rd_row[Generators];
  logic signed [GenW-1:0] gen_out_i[Generators];
  logic signed [GenW-1:0] gen_out_q[Generators];
  logic [Generators-1:0] gen_cross;

  for (genvar g = 0; g < Generators; g++) begin : g_gen
    mtp_cfr_generator #(
        .Index  (g),
        .Lead   (Lead),
        .RdLag  (RdLag),
        .Partner(Partner)
    ) u_gen (
        .clk         (clk),
        .rst_n       (rst_n),
        .slot        (slot_q),
        .alloc       (alloc[g]),
        .alloc_lane  (alloc_lane),
        .alloc_bank  (alloc_bank),
        .alloc_length(alloc_length),
        .alloc_hit   (alloc_hit),
        .alloc_scale (alloc_scale),
        .free        (gen_free[g]),
        .row0_copy   (row0_copy_q),
        .rd_req      (gen_rd_req[g]),
        .rd_bank     (gen_rd_bank[g]),
        .rd_row      (gen_rd_row[g]),
        .rd_data     (pulse_rd_data),
        .out_i       (gen_out_i[g]),
        .out_q       (gen_out_q[g]),
        .out_cross   (gen_cross[g]),
        .bank_use    (gen_bank_use[g])
    );
  end

  // Pulse read port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_rd_valid <= 1'b0;
      pulse_rd_bank  <= 1'b0;
      pulse_rd_row   <= '0;
    end else begin
      pulse_rd_valid <= gen_rd_req[slot_q];
      pulse_rd_bank  <= gen_rd_bank[slot_q];
      pulse_rd_row   <= gen_rd_row[slot_q];
    end
  end

  // Generator sums
  // Outputs of lane-1 pulses belong to the other lane, so they are summed apart
  // and sent over the link. Our own sum waits one clock to meet the other half's
  // sum, which is registered on arrival.
  logic signed [GenW:0] level1_i_q[2][4];
  logic signed [GenW:0] level1_q_q[2][4];
  logic signed [GenW+1:0] level2_i_q[2][2];
  logic signed [GenW+1:0] level2_q_q[2][2];
  logic signed [SumW-1:0] sum_i_q[2];
  logic signed [SumW-1:0] sum_q_q[2];
  logic signed [SumW-1:0] own_i_q;
  logic signed [SumW-1:0] own_q_q;
  logic signed [SumW-1:0] cross_i_q;
  logic signed [SumW-1:0] cross_q_q;
  logic signed [TotalW-1:0] total_i_q;
  logic signed [TotalW-1:0] total_q_q;
  logic signed [GenW-1:0] tree_i[2][Generators];
  logic signed [GenW-1:0] tree_q[2][Generators];

  always_comb begin
    for (int g = 0; g < Generators; g++) begin
      tree_i[0][g] = gen_cross[g] ? '0 : gen_out_i[g];
      tree_q[0][g] = gen_cross[g] ? '0 : gen_out_q[g];
      tree_i[1][g] = gen_cross[g] ? gen_out_i[g] : '0;
      tree_q[1][g] = gen_cross[g] ? gen_out_q[g] : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < 2; t++) begin
      for (int k = 0; k < 4; k++) begin
        level1_i_q[t][k] <= (GenW + 1)'(tree_i[t][2*k]) + (GenW + 1)'(tree_i[t][2*k+1]);
        level1_q_q[t][k] <= (GenW + 1)'(tree_q[t][2*k]) + (GenW + 1)'(tree_q[t][2*k+1]);
      end
      for (int k = 0; k < 2; k++) begin
        level2_i_q[t][k] <= (GenW + 2)'(level1_i_q[t][2*k]) + (GenW + 2)'(level1_i_q[t][2*k+1]);
        level2_q_q[t][k] <= (GenW + 2)'(level1_q_q[t][2*k]) + (GenW + 2)'(level1_q_q[t][2*k+1]);
      end
      sum_i_q[t] <= SumW'(level2_i_q[t][0]) + SumW'(level2_i_q[t][1]);
      sum_q_q[t] <= SumW'(level2_q_q[t][0]) + SumW'(level2_q_q[t][1]);
    end
    own_i_q   <= sum_i_q[0];
    own_q_q   <= sum_q_q[0];
    cross_i_q <= wide_q ? link_in.cross_i : '0;
    cross_q_q <= wide_q ? link_in.cross_q : '0;
    total_i_q <= TotalW'(own_i_q) + TotalW'(cross_i_q);
    total_q_q <= TotalW'(own_q_q) + TotalW'(cross_q_q);
  end

  assign link_out.cross_i = sum_i_q[1];
  assign link_out.cross_q = sum_q_q[1];

  // Subtract and saturate
  logic signed [DiffW-1:0] diff_i_q;
  logic signed [DiffW-1:0] diff_q_q;
  mtp_iq_t out_q;

  function automatic mtp_rail_t sat16(logic signed [DiffW-1:0] value);
    if (value > DiffW'(32767)) begin
      return 16'sh7fff;
    end else if (value < -DiffW'(32768)) begin
      return -16'sh8000;
    end
    return SampleW'(value);
  endfunction

  always_ff @(posedge clk) begin
    diff_i_q <= DiffW'(delayed_q.i) - DiffW'(total_i_q);
    diff_q_q <= DiffW'(delayed_q.q) - DiffW'(total_q_q);
    out_q.i  <= sat16(diff_i_q);
    out_q.q  <= sat16(diff_q_q);
  end

  // Fill after reset
  // The RAM holds no samples from before reset, so the stage passes zeros until the
  // first sample taken after reset reaches its output.
  localparam int unsigned FillW = $clog2(Depth + 1);

  logic [FillW-1:0] fill_q;
  logic             filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (!filled) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  assign filled      = fill_q == FillW'(Depth);

  assign dout.marker = marker_out;
  assign dout.s      = filled ? out_q : '0;

`ifndef SYNTHESIS
  // Bank switch spacing
  // A generator whose pulse fetches its own row 0 falls 1/8 row behind its read slot. We
  // keep two such pulses from following each other back to back on one generator, which
  // needs bank switches at least two pulse lengths apart. The commit spacing of the
  // configuration unit gives that in the chain.
  localparam int unsigned BankSwitchGap = 512;
  localparam int unsigned GapW = $clog2(BankSwitchGap + 1);

  logic [GapW-1:0] since_switch_q;
  logic bank_switch;

  assign bank_switch = din.marker && cfr_cfg.pulse_bank != pulse_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_switch_q <= GapW'(BankSwitchGap);
    end else if (bank_switch) begin
      since_switch_q <= GapW'(1);
    end else if (since_switch_q != GapW'(BankSwitchGap)) begin
      since_switch_q <= since_switch_q + 1'b1;
    end
  end

  a_bank_switch_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_switch |-> since_switch_q == GapW'(BankSwitchGap));

  a_one_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc));

  // Both halves of a wide pair allocate the same generators in the same clock
  a_pair_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) wide_q && $past(
      wide_q
  ) && $past(
      wide_q, 2
  ) |-> link_in.alloc == alloc_q);

  // A change of mode finds no pulse playing and no peak waiting
  a_mode_change_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      din.marker && wide != wide_q |-> any_gen_use == '0 && queue_bank == '0);

  a_fill_busy :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> pulse_bank_busy[fill_bank]);

  a_fill_other_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_capture_q && row0_fill_q |-> fill_bank_q != row0_bank_q);

  a_fill_beside_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> !(pulse_rd_valid && pulse_rd_bank == fill_bank));

  // Every pulse from row 0 finds the copy in place
  a_copy_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc != '0 && alloc_length >= PulseHalfW'(PulseCentre - 7) |-> row0_valid_q[alloc_bank]);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gen_rd_req));

  a_read_busy_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      pulse_rd_valid |-> pulse_bank_busy[pulse_rd_bank]);

  a_peak_bank_busy :
  assert property (@(posedge clk) disable iff (!rst_n) peak |-> pulse_bank_busy[peak_bank]);

  a_marker_latency :
  assert property (@(posedge clk) disable iff (!rst_n) din.marker |-> ##Depth dout.marker);

  // Banks in use stay busy
  a_applied_bank_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pulse_bank_busy[bank_now]);

  a_held_bank_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (any_gen_use & ~pulse_bank_busy) == '0);

  // A peak takes the bank of its own sample, however the selection changed since
  logic [PeakLatency-1:0] bank_history_q;
  logic [PeakLatency-1:0] history_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_history_q  <= '0;
      history_valid_q <= '0;
    end else begin
      bank_history_q  <= {bank_history_q[PeakLatency-2:0], bank_now};
      history_valid_q <= {history_valid_q[PeakLatency-2:0], 1'b1};
    end
  end

  a_peak_bank_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      peak && history_valid_q[PeakLatency-1] |-> peak_bank == bank_history_q[PeakLatency-1]);

  // A valid row-0 copy means its bank was busy, so no import could have changed row 0
  for (genvar b = 0; b < 2; b++) begin : g_copy_check
    a_copy_bank_busy :
    assert property (@(posedge clk) disable iff (!rst_n) row0_valid_q[b] |-> $past(
        pulse_bank_busy[b]
    ));
  end
`endif

endmodule
