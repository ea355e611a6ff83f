// Import engine: reads a 2,048-byte LUT table, a 1,024-byte pulse table or a
// 192-byte coefficient set over AR and R into one chain's LUT bank, pulse bank or
// coefficient store. R beats land in a four-beat buffer that sets rready. A LUT
// beat is split into four entries and a coefficient beat into two, which leave on
// their write port one per clock, and two pulse beats are joined into one row for
// the pulse write port. A read error stops the writes and drains the outstanding
// bursts before imp_error.
module mtp_dma_import
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 4
) (
    input  logic                               clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Command and status
    input  logic                               start,
    input  mtp_import_target_e                 start_target,
    input  logic               [ChainIdxW-1:0] start_chain,
    input  logic                               start_bank,
    input  logic               [ AxiAddrW-1:0] start_addr,
    output logic                               busy,
    output logic                               done,
    output logic                               error,
    // AXI read channels
    output mtp_axi_ax_t                        ar,
    output logic                               ar_valid,
    input  logic                               ar_ready,
    input  mtp_axi_r_t                         r,
    input  logic                               r_valid,
    output logic                               r_ready,
    // LUT write port
    output logic               [NumChains-1:0] lut_wr_valid,
    input  logic               [NumChains-1:0] lut_wr_ready,
    output mtp_lut_wr_t                        lut_wr,
    // Pulse write port
    output logic               [NumChains-1:0] pulse_wr_valid,
    input  logic               [NumChains-1:0] pulse_wr_ready,
    output mtp_pulse_wr_t                      pulse_wr,
    // Coefficient write port
    output logic                               coef_wr_valid,
    input  logic                               coef_wr_ready,
    output mtp_coef_wr_t                       coef_wr
);

  localparam logic [AxiIdW-1:0] ImportId = AxiIdW'(1);
  localparam logic [2:0] BeatSize = 3'd4;
  localparam int unsigned TableEntries = DpdBranches * LutEntries;
  localparam int unsigned EntryW = 32;
  localparam int unsigned EntriesPerBeat = AxiDataW / EntryW;
  localparam int unsigned LaneW = $clog2(EntriesPerBeat);
  localparam int unsigned EntryIdxW = $clog2(TableEntries);
  localparam int unsigned TableBeats = TableEntries / EntriesPerBeat;
  localparam int unsigned BeatsW = $clog2(TableBeats + 1);
  localparam int unsigned BeatsPerRow = PulseRowW / AxiDataW;
  localparam int unsigned PulseBeats = PulseRows * BeatsPerRow;
  localparam int unsigned PulseBeatIdxW = $clog2(PulseBeats);
  localparam int unsigned RowW = $clog2(PulseRows);
  localparam int unsigned MaxIssued = 4;
  localparam int unsigned IssuedW = $clog2(MaxIssued + 1);
  localparam int unsigned BufferBeats = 4;
  localparam int unsigned BufferCountW = $clog2(BufferBeats + 1);
  localparam int unsigned CoefW = 2 * FpW;
  localparam int unsigned CoefsPerBeat = AxiDataW / CoefW;
  localparam int unsigned CoefBeats = MaxCoefs / CoefsPerBeat;
  localparam int unsigned CoefCountW = $clog2(MaxCoefs + 1);

  typedef enum logic [1:0] {
    Idle,
    Run,
    Drain
  } state_e;

  state_e state_q;
  logic pulse_target_q;
  logic coef_target_q;
  logic [ChainIdxW-1:0] chain_q;
  logic bank_q;
  logic done_q;
  logic error_q;

  logic ar_valid_q;
  mtp_axi_ax_t ar_q;
  logic [IssuedW-1:0] issued_q;

  logic lut_valid_q;
  mtp_lut_wr_t lut_q;
  logic [EntryIdxW:0] entry_q;

  logic accept;
  logic burst_valid;
  logic [AxiAddrW-1:0] burst_addr;
  logic [AxiLenW-1:0] burst_len;
  logic ar_load;
  logic r_fire;
  logic r_error;
  logic r_last;

  logic beat_in_ready;
  logic beat_valid;
  logic beat_pop;
  logic [AxiDataW-1:0] beat;
  logic [BufferCountW-1:0] beat_count;

  logic pulse_valid_q;
  mtp_pulse_wr_t pulse_row_q;
  logic [PulseBeatIdxW:0] pulse_beat_q;
  logic [AxiDataW-1:0] low_half_q;
  logic pulse_ready;
  logic pulse_taken;
  logic pulse_load;
  logic low_load;
  logic pulse_loaded;

  logic lut_ready;
  logic lut_taken;
  logic lut_load;
  logic [LaneW-1:0] lane;
  logic table_loaded;
  logic coef_valid_q;
  mtp_coef_wr_t coef_q;
  logic [CoefCountW-1:0] coef_count_q;
  logic coef_ready;
  logic coef_taken;
  logic coef_load;
  logic coef_lane;
  logic coefs_loaded;
  logic [BeatsW-1:0] start_beats;
  logic finish_run;
  logic finish_drain;

  // Start
  assign accept = start && state_q == Idle &&
      (start_target inside {ImportLut, ImportPulse, ImportCoef}) && 32'(start_chain) < NumChains;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= Idle;
      pulse_target_q <= 1'b0;
      coef_target_q <= 1'b0;
      chain_q <= '0;
      bank_q <= 1'b0;
      done_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
      case (state_q)
        Idle: begin
          if (accept) begin
            state_q <= Run;
            pulse_target_q <= start_target == ImportPulse;
            coef_target_q <= start_target == ImportCoef;
            chain_q <= start_chain;
            bank_q <= start_bank;
          end else if (start) begin
            error_q <= 1'b1;
          end
        end
        Run: begin
          if (r_error) begin
            state_q <= Drain;
          end else if (finish_run) begin
            state_q <= Idle;
            done_q  <= 1'b1;
          end
        end
        default: begin
          if (finish_drain) begin
            state_q <= Idle;
            error_q <= 1'b1;
          end
        end
      endcase
    end
  end

  assign busy  = state_q != Idle;
  assign done  = done_q;
  assign error = error_q;

  // AR bursts
  always_comb begin
    case (start_target)
      ImportPulse: start_beats = BeatsW'(PulseBeats);
      ImportCoef: start_beats = BeatsW'(CoefBeats);
      default: start_beats = BeatsW'(TableBeats);
    endcase
  end

  mtp_dma_burst #(
      .BeatsW(BeatsW)
  ) u_burst (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (accept),
      .start_addr (start_addr),
      .start_beats(start_beats),
      .take       (ar_load),
      .valid      (burst_valid),
      .addr       (burst_addr),
      .len        (burst_len)
  );

  assign ar_load = state_q == Run && !r_error && burst_valid && (!ar_valid_q || ar_ready) &&
      issued_q < IssuedW'(MaxIssued);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_q.id <= ImportId;
      ar_q.addr <= burst_addr;
      ar_q.len <= burst_len;
      ar_q.size <= BeatSize;
      ar_q.burst <= AxiBurstIncr;
    end
  end

  assign ar = ar_q;
  assign ar_valid = ar_valid_q;

  // A burst is outstanding from its AR load to its last beat.
  assign r_ready = (state_q == Run && beat_in_ready) || state_q == Drain;
  assign r_fire = r_valid && r_ready;
  assign r_last = r_fire && r.last;
  assign r_error = state_q == Run && r_fire && r.resp[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if (ar_load && !r_last) begin
      issued_q <= issued_q + 1'b1;
    end else if (r_last && !ar_load) begin
      issued_q <= issued_q - 1'b1;
    end
  end

  // Beat buffer, flushed after an error
  mtp_fifo #(
      .data_t(logic [AxiDataW-1:0]),
      .Depth (BufferBeats)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (state_q == Run && r_fire && !r.resp[1]),
      .in_ready (beat_in_ready),
      .in_data  (r.data),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat),
      .count    (beat_count)
  );

  // LUT writes
  assign lut_taken = !lut_valid_q || lut_ready;
  assign lane = entry_q[LaneW-1:0];
  assign table_loaded = entry_q[EntryIdxW];
  assign lut_load = state_q == Run && !pulse_target_q && !coef_target_q && !r_error &&
      beat_valid && !table_loaded && lut_taken;
  assign beat_pop = (lut_load && lane == LaneW'(EntriesPerBeat - 1)) || low_load || pulse_load ||
      (coef_load && coef_lane) || (state_q == Drain && beat_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lut_valid_q <= 1'b0;
      entry_q <= '0;
    end else begin
      if (lut_load) begin
        lut_valid_q <= 1'b1;
      end else if (lut_ready) begin
        lut_valid_q <= 1'b0;
      end

      if (accept) begin
        entry_q <= '0;
      end else if (lut_load) begin
        entry_q <= entry_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lut_load) begin
      lut_q.chain  <= chain_q;
      lut_q.bank   <= bank_q;
      lut_q.branch <= entry_q[EntryIdxW-1:LutIdxW];
      lut_q.entry  <= entry_q[LutIdxW-1:0];
      lut_q.gain   <= beat[lane*EntryW+:EntryW];
    end
  end

  always_comb begin
    lut_ready = 1'b0;
    for (int unsigned c = 0; c < NumChains; c++) begin
      lut_wr_valid[c] = lut_valid_q && chain_q == ChainIdxW'(c);
      lut_ready |= lut_wr_ready[c] && chain_q == ChainIdxW'(c);
    end
  end
  assign lut_wr = lut_q;

  // Coefficient writes, entry 2i from bits 63:0 of beat i
  assign coef_taken = !coef_valid_q || coef_ready;
  assign coef_lane = coef_count_q[0];
  assign coefs_loaded = coef_count_q == CoefCountW'(MaxCoefs);
  assign coef_load = state_q == Run && coef_target_q && !r_error && beat_valid && !coefs_loaded &&
      coef_taken;
  assign coef_ready = coef_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_valid_q <= 1'b0;
      coef_count_q <= '0;
    end else begin
      if (coef_load) begin
        coef_valid_q <= 1'b1;
      end else if (coef_ready) begin
        coef_valid_q <= 1'b0;
      end

      if (accept) begin
        coef_count_q <= '0;
      end else if (coef_load) begin
        coef_count_q <= coef_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (coef_load) begin
      coef_q.chain <= chain_q;
      coef_q.index <= coef_count_q;
      coef_q.value <= coef_lane ? beat[CoefW+:CoefW] : beat[CoefW-1:0];
    end
  end

  assign coef_wr_valid = coef_valid_q;
  assign coef_wr = coef_q;

  // Pulse rows, low half first
  assign pulse_taken = !pulse_valid_q || pulse_ready;
  assign pulse_loaded = pulse_beat_q[PulseBeatIdxW];
  assign low_load = state_q == Run && pulse_target_q && !r_error && beat_valid && !pulse_loaded &&
      !pulse_beat_q[0];
  assign pulse_load = state_q == Run && pulse_target_q && !r_error && beat_valid && !pulse_loaded &&
      pulse_beat_q[0] && pulse_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_valid_q <= 1'b0;
      pulse_beat_q  <= '0;
    end else begin
      if (pulse_load) begin
        pulse_valid_q <= 1'b1;
      end else if (pulse_ready) begin
        pulse_valid_q <= 1'b0;
      end

      if (accept) begin
        pulse_beat_q <= '0;
      end else if (low_load || pulse_load) begin
        pulse_beat_q <= pulse_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (low_load) begin
      low_half_q <= beat;
    end
    if (pulse_load) begin
      pulse_row_q.chain <= chain_q;
      pulse_row_q.bank  <= bank_q;
      pulse_row_q.row   <= pulse_beat_q[PulseBeatIdxW-1-:RowW];
      pulse_row_q.data  <= {beat, low_half_q};
    end
  end

  always_comb begin
    pulse_ready = 1'b0;
    for (int unsigned c = 0; c < NumChains; c++) begin
      pulse_wr_valid[c] = pulse_valid_q && chain_q == ChainIdxW'(c);
      pulse_ready |= pulse_wr_ready[c] && chain_q == ChainIdxW'(c);
    end
  end
  assign pulse_wr = pulse_row_q;

  // Ends
  always_comb begin
    if (pulse_target_q) finish_run = pulse_loaded && pulse_taken;
    else if (coef_target_q) finish_run = coefs_loaded && coef_taken;
    else finish_run = table_loaded && lut_taken;
  end

  assign finish_drain = !ar_valid_q && issued_q == '0 && !beat_valid && lut_taken && pulse_taken &&
      coef_taken;

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && !r_ready |=> r_valid && $stable(
      r
  ));

  a_lut_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lut_valid_q && !lut_ready |=> lut_valid_q && $stable(
      lut_wr
  ));

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid |-> (ar.len <= AxiLenW'(15)) && ar.size == BeatSize && ar.burst == AxiBurstIncr &&
      ar.addr[3:0] == '0);

  a_ar_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid |-> {1'b0, ar.addr[11:4]} + {1'b0, ar.len} < 9'd256);

  a_issued_range :
  assert property (@(posedge clk) disable iff (!rst_n) (issued_q <= IssuedW'(MaxIssued)));

  a_no_r_without_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid |-> issued_q != '0 && r.id == ImportId);

  a_pulse_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pulse_valid_q && !pulse_ready |=> pulse_valid_q && $stable(
      pulse_wr
  ));

  a_one_lut_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lut_wr_valid));

  a_one_pulse_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pulse_wr_valid));

  a_one_write_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {lut_valid_q, pulse_valid_q, coef_valid_q}
  ));

  a_coef_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_valid_q && !coef_ready |=> coef_valid_q && $stable(
      coef_wr
  ));

  a_done_all_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == Run && finish_run |-> issued_q == '0 && !ar_valid && !burst_valid &&
      beat_count == '0);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == Idle |-> !ar_valid && !r_ready && issued_q == '0 && !lut_valid_q &&
      !pulse_valid_q && !coef_valid_q);
`endif

endmodule
