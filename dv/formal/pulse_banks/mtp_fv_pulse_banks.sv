// Formal harness of pulse bank atomicity from the register file to the CFR pulse store.
module mtp_fv_pulse_banks
  import mtp_pkg::*;
  import mtp_cfg_reg_pkg::*;
(
    input logic                               clk,
    input mtp_iq_t                            sample,
    input logic                               take,
    input mtp_cfg_t                           snapshot,
    input logic                               import_write,
    input mtp_import_target_e                 import_target,
    input logic               [ChainIdxW-1:0] import_chain,
    input logic                               import_bank,
    input logic                               refused_clear,
    input logic                               imp_done,
    input logic                               imp_error,
    input logic                               pulse_wr_valid,
    input mtp_pulse_wr_t                      pulse_wr,
    input logic               [          9:0] stage_delay
);

  localparam int unsigned NumChains = 1;
  localparam int unsigned Generators = CfrGenerators;
  localparam int unsigned PeakLatency = 32;
  localparam int unsigned MaxStageDelay = 600;
  // The peak queue is cut to two entries, which still fills and drains in every order
  localparam int unsigned QueueDepth = 2;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Register file side
  mtp_cfg_t                           cfg;
  logic                               commit_marker;
  logic                               pending;
  mtp_bank_use_t                      bank_use;
  logic          [MaxChains-1:0]      pending_adapt;
  logic                               import_accept;
  logic                               imp_busy;
  logic          [MaxChains-1:0][1:0] pulse_valid;
  logic          [MaxChains-1:0][1:0] pulse_importing;

  mtp_cfg_commit #(
      .NumChains(NumChains)
  ) u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .take          (take),
      .snapshot      (snapshot),
      .lut_owned     ('0),
      .lut_owned_bank('0),
      .lut_writeback ('0),
      .cfg           (cfg),
      .strobe        (),
      .marker        (commit_marker),
      .pending       (pending),
      .busy          (),
      .strobe_count  (),
      .stamp         (),
      .bank_use      (bank_use),
      .tx_change     (),
      .pending_adapt (pending_adapt)
  );

  mtp_cfg_banks #(
      .NumChains(NumChains)
  ) u_banks (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .bank_use       (bank_use),
      .pending_adapt  (pending_adapt),
      .import_write   (import_write),
      .import_target  (import_target),
      .import_chain   (import_chain),
      .import_bank    (import_bank),
      .refused_clear  (refused_clear),
      .import_result  (),
      .import_accept  (import_accept),
      .imp_done       (imp_done),
      .imp_error      (imp_error),
      .lut_bank_own   ('0),
      .job_busy       (1'b0),
      .job_chain      ('0),
      .lut_write_begin('0),
      .lut_write_end  ('0),
      .imp_busy       (imp_busy),
      .imp_reason     (),
      .imp_refused    (),
      .pulse_valid    (pulse_valid),
      .lut_valid      (),
      .pulse_importing(pulse_importing),
      .lut_importing  (),
      .table_importing()
  );

  // Commit writes
  // A commit is refused while the pending struct is occupied, when a chain that reads its
  // pulse bank selects an invalid one, or when it selects the bank under import whatever
  // its settings, and it never shares an APB cycle with an import.
  function automatic logic reads_pulse(mtp_chain_cfg_t chain);
    return chain.enable && chain.cfr.stages != '0;
  endfunction

  always_comb begin
    if (rst_n) begin
      assume (!take || !pending);
      assume (!take || !import_write);
      assume (!take || !reads_pulse(
          snapshot.chain[0]
      ) || pulse_valid[0][snapshot.chain[0].cfr.pulse_bank]);
      assume (!take || !pulse_importing[0][snapshot.chain[0].cfr.pulse_bank]);
    end
  end

  // Stage marker
  // The commit marker reaches the stage input after a fixed delay of the transmit path,
  // which is left free here and stays below the marker's time in flight.
  logic [9:0] since_marker_q = '0;
  logic       marker_travel_q = 1'b0;
  logic       stage_marker;

  logic [9:0] stage_delay_q = '0;

  always_ff @(posedge clk) begin
    stage_delay_q <= stage_delay;
  end

  always_comb begin
    assume (stage_delay != '0 && 32'(stage_delay) <= MaxStageDelay);
    if (rst_n) begin
      assume (stage_delay == stage_delay_q);
    end
  end

  assign stage_marker = marker_travel_q && since_marker_q == stage_delay;

  always_ff @(posedge clk) begin
    if (!rst_n || commit_marker) begin
      since_marker_q  <= 10'd1;
      marker_travel_q <= rst_n;
    end else if (marker_travel_q) begin
      since_marker_q  <= since_marker_q + 1'b1;
      marker_travel_q <= !stage_marker;
    end
  end

  // Stage and pulse store
  mtp_tx_sample_t                 din;
  logic                           pulse_rd_valid;
  logic                           pulse_rd_bank;
  logic           [          4:0] pulse_rd_row;
  logic           [PulseRowW-1:0] pulse_rd_data;
  logic                           fill_valid;
  logic                           fill_bank;
  logic           [PulseRowW-1:0] fill_data;
  logic           [          1:0] pulse_bank_busy;
  logic                           pulse_wr_ready;

  assign din.marker = stage_marker;
  assign din.s      = sample;

  mtp_cfr_stage #(
      .Index     (0),
      .QueueDepth(QueueDepth)
  ) u_stage (
      .clk            (clk),
      .rst_n          (rst_n),
      .din            (din),
      .cfr_cfg        (cfg.chain[0].cfr),
      .wide           (1'b0),
      .dout           (),
      .miss_event     (),
      .pulse_rd_valid (pulse_rd_valid),
      .pulse_rd_bank  (pulse_rd_bank),
      .pulse_rd_row   (pulse_rd_row),
      .pulse_rd_data  (pulse_rd_data),
      .fill_valid     (fill_valid),
      .fill_bank      (fill_bank),
      .fill_data      (fill_data),
      .pulse_bank_busy(pulse_bank_busy),
      .link_out       (),
      .link_in        ('0)
  );

  mtp_cfr_pulse_store u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_valid  (pulse_rd_valid),
      .rd_bank   (pulse_rd_bank),
      .rd_row    (pulse_rd_row),
      .rd_data   (pulse_rd_data),
      .fill_valid(fill_valid),
      .fill_bank (fill_bank),
      .fill_data (fill_data),
      .bank_busy (pulse_bank_busy),
      .wr_valid  (pulse_wr_valid),
      .wr_ready  (pulse_wr_ready),
      .wr        (pulse_wr)
  );

  // Import writes come only from the import in flight, into its own bank
  always_comb begin
    if (rst_n) begin
      assume (!pulse_wr_valid || (imp_busy && u_banks.imp_target_q == ImportPulse &&
          pulse_wr.bank == u_banks.imp_bank_q));
    end
  end

  // Banks that a configuration reads
  logic committed_reads;
  logic pending_reads;
  logic [1:0] written;

  assign committed_reads = reads_pulse(cfg.chain[0]);
  assign pending_reads   = pending && reads_pulse(u_commit.pending_cfg_q.chain[0]);

  for (genvar b = 0; b < 2; b++) begin : g_written
    assign written[b] = u_store.ram_we[b];
  end

  // Bank that applies to each input sample, and to each peak
  logic                   applied_bank_q = 1'b0;
  logic                   applied_bank;
  logic [PeakLatency-1:0] applied_history_q = '0;
  logic [PeakLatency-1:0] applied_seen_q = '0;

  assign applied_bank = stage_marker ? cfg.chain[0].cfr.pulse_bank : applied_bank_q;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      applied_bank_q <= applied_bank;
      applied_history_q <= {applied_history_q[PeakLatency-2:0], applied_bank};
      applied_seen_q <= {applied_seen_q[PeakLatency-2:0], 1'b1};
    end
  end

  // Row 0 of a bank changes after the stage last copied it
  logic [1:0] row0_stale_q = 2'b11;

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (written[b] && pulse_wr.row == '0) begin
        row0_stale_q[b] <= 1'b1;
      end else if ((u_stage.row0_fill_q && u_stage.row0_bank_q == 1'(b)) ||
                   (u_stage.fill_capture_q && u_stage.fill_bank_q == 1'(b))) begin
        row0_stale_q[b] <= 1'b0;
      end
    end
  end

  // Induction helpers of the register file, the peak pipeline and the row-0 copy
  // A generator waits Lead = 23 clocks at the stage depth of 192, so a pending pulse
  // counts its phase from -22 up to -1
  localparam int unsigned CfgDelay = 9;
  localparam logic signed [5:0] FirstPhase = -6'sd22;

  logic import_pulse;
  logic [PeakLatency-1:0] pipeline_ok;
  logic [Generators-1:0] start_from_copy;

  assign import_pulse = imp_busy && u_banks.imp_target_q == ImportPulse;

  // Stages still holding their reset value carry no enable and no peak
  for (genvar i = 0; i < PeakLatency; i++) begin : g_pipeline
    logic stage_bank;
    logic stage_live;
    logic count_ok;

    if (i < CfgDelay) begin : g_cfg
      assign stage_bank = u_stage.u_peak.u_cfg_delay.g_stages.stages_q[i][3];
      assign stage_live = u_stage.u_peak.u_cfg_delay.g_stages.stages_q[i][4];
    end else if (i == CfgDelay) begin : g_compare
      assign stage_bank = u_stage.u_peak.bank_cmp_q;
      assign stage_live = u_stage.u_peak.enable_cmp_q;
    end else if (i == CfgDelay + 1) begin : g_qualify
      assign stage_bank = u_stage.u_peak.bank_q;
      assign stage_live = u_stage.u_peak.peak_q;
    end else begin : g_peak
      assign stage_bank = u_stage.u_peak.u_peak_delay.g_stages.stages_q[i-CfgDelay-2][0];
      assign stage_live = u_stage.u_peak.u_peak_delay.g_stages.stages_q[i-CfgDelay-2][1];
    end

    assign count_ok = 32'(u_stage.engine_count_q[applied_history_q[i]]) >= PeakLatency - i;
    if (i == 0) begin : g_first
      assign pipeline_ok[i] = applied_seen_q[i] ? stage_bank == applied_history_q[i] && count_ok :
          !stage_live;
    end else begin : g_next
      assign pipeline_ok[i] = applied_seen_q[i] ? applied_seen_q[i-1] &&
          stage_bank == applied_history_q[i] && count_ok : !stage_live;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      applied_tracks_stage : assert (applied_bank_q == u_stage.pulse_bank_q);
      peak_pipeline : assert (&pipeline_ok);
      import_bank_invalid : assert (!import_pulse || !pulse_valid[0][u_banks.imp_bank_q]);
      committed_valid : assert (!committed_reads || pulse_valid[0][cfg.chain[0].cfr.pulse_bank]);
      pending_valid :
      assert (!pending_reads || pulse_valid[0][u_commit.pending_cfg_q.chain[0].cfr.pulse_bank]);
      row0_copy_fresh : assert ((u_stage.row0_valid_q & row0_stale_q) == '0);
    end
  end

  // Queue occupancy
  // Entries from the read pointer on, count of them, are the valid ones.
  for (genvar k = 0; k < QueueDepth; k++) begin : g_queue_check
    logic [$clog2(QueueDepth)-1:0] offset;

    assign offset = $clog2(QueueDepth)'(k) - u_stage.u_queue.rd_ptr_q;

    always_ff @(posedge clk) begin
      if (rst_n) begin
        queue_valid_span :
        assert (u_stage.u_queue.valid_q[k] == (32'(offset) < 32'(u_stage.u_queue.count_q)));
        queue_lane_zero : assert (!u_stage.u_queue.valid_q[k] || !u_stage.u_queue.mem_q[k].lane);
      end
    end
  end

  // Lanes stay zero with wide clear
  always_ff @(posedge clk) begin
    if (rst_n) begin
      queue_count_range : assert (32'(u_stage.u_queue.count_q) <= QueueDepth);
      queue_pointers :
      assert (u_stage.u_queue.wr_ptr_q == $clog2(
          QueueDepth
      )'(u_stage.u_queue.rd_ptr_q + $clog2(
          QueueDepth
      )'(u_stage.u_queue.count_q)));
      wide_pipeline_zero :
      assert (!u_stage.u_peak.wide_cmp_q && !u_stage.u_peak.lane_q && !u_stage.u_peak.wide_q &&
          !u_stage.u_peak.other_q_scale && !u_stage.wide_q);
    end
  end

  for (genvar i = 0; i < CfgDelay; i++) begin : g_wide_check
    always_ff @(posedge clk) begin
      if (rst_n) begin
        wide_delay_zero : assert (!u_stage.u_peak.u_wide_delay.g_stages.stages_q[i]);
      end
    end
  end

  for (genvar i = 0; i < PeakLatency - CfgDelay - 2; i++) begin : g_lane_check
    always_ff @(posedge clk) begin
      if (rst_n) begin
        lane_pipeline_zero : assert (u_stage.u_peak.u_lane_delay.g_stages.stages_q[i] == '0);
      end
    end
  end

  // Properties of the register file and the store
  always_ff @(posedge clk) begin
    if (rst_n) begin
      import_not_committed :
      assert (!(imp_busy && u_banks.imp_target_q == ImportPulse) || !committed_reads ||
          cfg.chain[0].cfr.pulse_bank != u_banks.imp_bank_q);
      import_not_pending :
      assert (!(imp_busy && u_banks.imp_target_q == ImportPulse) || !pending_reads ||
          u_commit.pending_cfg_q.chain[0].cfr.pulse_bank != u_banks.imp_bank_q);
      // No configuration selects the bank under import, even with CFR off, so the stage
      // applies it only until a marker already on its way arrives, and never holds the
      // import beyond that and the pulses it started
      import_chain_mapped : assert (!imp_busy || u_banks.imp_chain_q == '0);
      import_unselected : assert (!import_pulse || !bank_use.pulse_selected[0][u_banks.imp_bank_q]);
      applied_settled :
      assert (marker_travel_q || commit_marker || applied_bank_q == cfg.chain[0].cfr.pulse_bank);
      import_not_applied :
      assert (!import_pulse || marker_travel_q || applied_bank_q != u_banks.imp_bank_q);
      write_cover : cover (written != '0);
      request_playing_cover : cover (u_stage.gen_rd_req[0] && u_stage.g_gen[0].u_gen.play_q);
      start_from_copy_cover : cover (start_from_copy != '0);
      read_busy : assert (!pulse_rd_valid || pulse_bank_busy[pulse_rd_bank]);
      fill_busy : assert (!fill_valid || pulse_bank_busy[fill_bank]);

    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank_check
    always_ff @(posedge clk) begin
      if (rst_n) begin
        write_not_committed :
        assert (!written[b] || !committed_reads || cfg.chain[0].cfr.pulse_bank != 1'(b));
        write_not_pending :
        assert (!written[b] || !pending_reads ||
            u_commit.pending_cfg_q.chain[0].cfr.pulse_bank != 1'(b));
        write_not_applied : assert (!written[b] || applied_bank != 1'(b));
        write_not_read : assert (!written[b] || !(pulse_rd_valid && pulse_rd_bank == 1'(b)));
        write_not_filled : assert (!written[b] || !(fill_valid && fill_bank == 1'(b)));
      end
    end
  end

  // Properties of each generator
  for (genvar g = 0; g < Generators; g++) begin : g_gen_check
    logic       request_q = 1'b0;
    logic       request_bank_q = 1'b0;
    logic       pend_keep_q = 1'b0;
    logic       pend_bank_q = 1'b0;
    logic       play_keep_q = 1'b0;
    logic       play_bank_q = 1'b0;
    logic       fetch_bank;
    logic       pend_q;
    logic       play_q;
    logic [1:0] bank_use;

    assign pend_q = u_stage.g_gen[g].u_gen.pend_q;
    assign play_q = u_stage.g_gen[g].u_gen.play_q;
    assign bank_use = u_stage.gen_bank_use[g];

    // Rows go to the pending pulse once its list has started, else to the playing one
    assign fetch_bank = (pend_q && u_stage.g_gen[g].u_gen.pend_fetch_q) ?
        u_stage.g_gen[g].u_gen.pend_bank_q : u_stage.g_gen[g].u_gen.play_bank_q;

    always_ff @(posedge clk) begin
      request_q <= rst_n && u_stage.gen_rd_req[g];
      request_bank_q <= u_stage.gen_rd_bank[g];
      pend_keep_q <= rst_n && pend_q && !u_stage.g_gen[g].u_gen.starting;
      pend_bank_q <= u_stage.g_gen[g].u_gen.pend_bank_q;
      play_keep_q    <= rst_n && play_q &&
          u_stage.g_gen[g].u_gen.tap_q != u_stage.g_gen[g].u_gen.play_last_q;
      play_bank_q <= u_stage.g_gen[g].u_gen.play_bank_q;
    end

    // Row queue of the generator
    // The queue is taken never to run dry, which is the generator's own simulation
    // assertion. With that assumed, rows in the queue and in flight always make up
    // the gap between the row being fetched and the row being played.
    logic signed [ 5:0] phase;
    logic        [ 7:0] tap;
    logic        [ 7:0] last;
    logic        [ 7:0] left;
    logic        [31:0] consumed;
    logic        [31:0] queued;
    logic        [31:0] requested;
    logic        [31:0] first_row;
    logic        [31:0] play_left;
    logic               fetch_q;
    logic               pend_fetch_q;

    assign start_from_copy[g] = u_stage.g_gen[g].u_gen.starting &&
        u_stage.g_gen[g].u_gen.pend_hit_q;
    assign phase = u_stage.g_gen[g].u_gen.pend_phase_q;
    assign tap = u_stage.g_gen[g].u_gen.tap_q;
    assign last = u_stage.g_gen[g].u_gen.play_last_q;
    assign left = u_stage.g_gen[g].u_gen.left_q;
    assign fetch_q = u_stage.g_gen[g].u_gen.fetch_q;
    assign pend_fetch_q = u_stage.g_gen[g].u_gen.pend_fetch_q;
    assign consumed = 32'd1 + 32'(tap[7:3]);
    assign queued = 32'(u_stage.g_gen[g].u_gen.queue_count_q) +
        32'(u_stage.g_gen[g].u_gen.capture_q[0]) + 32'(u_stage.g_gen[g].u_gen.capture_q[1]);
    assign requested = fetch_q ? 32'(u_stage.g_gen[g].u_gen.fetch_row_q) :
        32'(u_stage.g_gen[g].u_gen.fetch_last_q) + 32'd1;
    assign first_row = u_stage.g_gen[g].u_gen.pend_hit_q ? 32'd1 :
        32'(u_stage.g_gen[g].u_gen.first_row);
    assign play_left = play_q ? 32'(last[7:3]) - 32'(tap[7:3]) : 32'd0;

    always_comb begin
      if (rst_n) begin
        assume (!u_stage.g_gen[g].u_gen.pop || u_stage.g_gen[g].u_gen.queue_count_q != '0);
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        pend_phase_range : assert (!pend_q || (phase >= FirstPhase && phase <= -6'sd1));
        play_tap_range :
        assert (!play_q || (32'(tap) < PulseTaps && tap <= last && 32'(last) < PulseTaps &&
            (last[2:0] == 3'd7 || 32'(last) == PulseTaps - 1)));
        play_left_count : assert (play_q ? left == last - tap : left == '0);
        no_lag :
        assert (!u_stage.g_gen[g].u_gen.lag_q && !u_stage.g_gen[g].u_gen.pend_lane_q &&
            !u_stage.g_gen[g].u_gen.play_cross_q);
        pend_after_play : assert (!(pend_q && play_q) || 32'(left) < 32'(-phase));
        fetch_last_range :
        assert (32'(u_stage.g_gen[g].u_gen.fetch_last_q) < PulseRows &&
            (!fetch_q || u_stage.g_gen[g].u_gen.fetch_row_q <= u_stage.g_gen[g].u_gen.fetch_last_q));
        fetch_last_pending :
        assert (!(pend_q && pend_fetch_q) ||
            u_stage.g_gen[g].u_gen.fetch_last_q == u_stage.g_gen[g].u_gen.last_row);
        fetch_last_playing :
        assert ((pend_q && pend_fetch_q) || !play_q ||
            32'(u_stage.g_gen[g].u_gen.fetch_last_q) == 32'(last[7:3]));
        queue_range :
        assert (queued <= 32'd2 && !(u_stage.g_gen[g].u_gen.capture_q[0] &&
            u_stage.g_gen[g].u_gen.capture_q[1]));
        capture_slot_0 :
        assert (!u_stage.g_gen[g].u_gen.capture_q[0] || u_stage.slot_q == 3'(g + 1));
        capture_slot_1 :
        assert (!u_stage.g_gen[g].u_gen.capture_q[1] || u_stage.slot_q == 3'(g + 2));
        fetch_pending :
        assert (!(pend_q && pend_fetch_q) || ((!fetch_q ||
            u_stage.g_gen[g].u_gen.fetch_bank_q == u_stage.g_gen[g].u_gen.pend_bank_q) &&
            queued == play_left + requested - first_row));
        fetch_playing :
        assert ((pend_q && pend_fetch_q) || !fetch_q || (play_q &&
            u_stage.g_gen[g].u_gen.fetch_bank_q == u_stage.g_gen[g].u_gen.play_bank_q));
        queue_playing :
        assert ((pend_q && pend_fetch_q) || !play_q || queued == requested - consumed);
        queue_idle : assert (play_q || (pend_q && pend_fetch_q) || (!fetch_q && queued == 0));
        hit_from_row0 :
        assert (!(pend_q && u_stage.g_gen[g].u_gen.pend_hit_q) || u_stage.g_gen[g].u_gen.first_row == '0);
        hit_valid :
        assert (!(pend_q && u_stage.g_gen[g].u_gen.pend_hit_q) ||
            u_stage.row0_valid_q[u_stage.g_gen[g].u_gen.pend_bank_q]);
        request_registered :
        assert (!request_q || (pulse_rd_valid && pulse_rd_bank == request_bank_q));
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        write_not_held : assert ((written & bank_use) == '0);
        request_own_bank :
        assert (!u_stage.gen_rd_req[g] || ((pend_q || play_q) &&
            u_stage.gen_rd_bank[g] == fetch_bank));
        read_still_held : assert (!request_q || bank_use[request_bank_q]);
        pend_bank_kept :
        assert (!pend_keep_q || (pend_q && u_stage.g_gen[g].u_gen.pend_bank_q == pend_bank_q));
        play_bank_kept :
        assert (!play_keep_q || (play_q && u_stage.g_gen[g].u_gen.play_bank_q == play_bank_q));
        row0_copy_current :
        assert (!(u_stage.g_gen[g].u_gen.starting && u_stage.g_gen[g].u_gen.pend_hit_q) ||
            !row0_stale_q[u_stage.g_gen[g].u_gen.pend_bank_q]);
      end
    end
  end

endmodule
