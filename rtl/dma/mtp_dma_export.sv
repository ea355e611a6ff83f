// Export engine: copies one capture slot to host memory over AW, W and B.
// It acquires the slot, reads its words through the capture reader port into
// a four-word buffer and sends two W beats per word, behind AW bursts of up to
// 16 beats with up to eight outstanding. A write error stops new bursts and
// finishes the committed ones with zero strobes before the slot is released.
module mtp_dma_export
  import mtp_pkg::*;
#(
    parameter type req_t = mtp_cap_req_t,
    parameter type rsp_t = mtp_cap_rsp_t
) (
    input  logic                       clk,
    // The assertions sample rst_n in disable iff, which Verilator reports as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Command and status
    input  logic                       start,
    input  logic        [CapSlotW-1:0] start_slot,
    input  logic                       start_ref,
    input  logic                       start_fb,
    input  logic        [AxiAddrW-1:0] start_addr,
    input  logic        [ CapLenW-1:0] eff_len,
    output logic                       busy,
    output logic                       done,
    output logic                       error,
    output logic                       refused,
    // Capture reader and slot
    output logic                       req_valid,
    input  logic                       req_ready,
    output req_t                       req,
    input  logic                       rsp_valid,
    input  rsp_t                       rsp,
    output logic                       acquire_valid,
    output logic        [CapSlotW-1:0] acquire_slot,
    input  logic                       acquire_ok,
    output logic                       release_valid,
    output logic        [CapSlotW-1:0] release_slot,
    // AXI write channels
    output mtp_axi_ax_t                aw,
    output logic                       aw_valid,
    input  logic                       aw_ready,
    output mtp_axi_w_t                 w,
    output logic                       w_valid,
    input  logic                       w_ready,
    input  mtp_axi_b_t                 b,
    input  logic                       b_valid,
    output logic                       b_ready
);

  localparam logic [AxiIdW-1:0] ExportId = AxiIdW'(0);
  localparam logic [2:0] BeatSize = 3'd4;
  localparam int unsigned HalfW = CapWordW / 2;
  localparam int unsigned BurstLenW = 4;
  localparam int unsigned MaxIssued = 8;
  localparam int unsigned IssuedW = $clog2(MaxIssued + 1);
  localparam int unsigned BufferWords = 4;
  localparam int unsigned ReservedW = $clog2(BufferWords + 1);
  localparam int unsigned RegionWordsW = CapAddrW;
  localparam int unsigned SlotWordsW = CapAddrW - 1;
  localparam int unsigned WordsW = CapAddrW + 1;
  localparam int unsigned BeatsW = WordsW + 1;
  localparam int unsigned MinWordsLog2 = 8;

  typedef enum logic [1:0] {
    Idle,
    Run,
    Drain
  } state_e;

  state_e state_q;
  logic [CapSlotW-1:0] slot_q;
  logic done_q;
  logic error_q;
  logic refused_q;
  logic release_q;

  logic region_q;
  logic [SlotWordsW-1:0] offset_q;
  logic [SlotWordsW-1:0] slot_base_q;
  logic [RegionWordsW-1:0] region_words_q;
  logic [RegionWordsW-1:0] region_left_q;
  logic [WordsW-1:0] read_left_q;
  logic read_hold_q;
  logic [ReservedW-1:0] reserved_q;

  logic aw_valid_q;
  mtp_axi_ax_t aw_q;
  logic [IssuedW-1:0] issued_q;

  logic [BurstLenW-1:0] beat_q;
  logic half_q;
  logic strobe_off_q;

  logic accept;
  logic [CapLenW-1:0] length;
  logic [RegionWordsW-1:0] start_region_words;
  logic [SlotWordsW-1:0] start_slot_base;
  logic [WordsW-1:0] start_words;

  logic read_grant;
  logic word_valid;
  logic word_pop;
  logic [CapWordW-1:0] word;
  logic word_in_ready;
  logic [ReservedW-1:0] word_count;

  logic burst_valid;
  logic [AxiAddrW-1:0] burst_addr;
  logic [AxiLenW-1:0] burst_len;
  logic aw_load;
  logic aw_fire;

  logic len_valid;
  logic [BurstLenW-1:0] len_head;
  logic len_in_ready;
  logic [IssuedW-1:0] len_count;
  logic w_fire;
  logic w_last;

  logic b_fire;
  logic b_error;
  logic finish;

  // Start and slot acquire
  assign acquire_valid = start && state_q == Idle && (start_ref || start_fb);
  assign acquire_slot = start_slot;
  assign accept = acquire_valid && acquire_ok;

  // The capture memory never reports length 3, and it would mean 8,192 samples.
  assign length = (eff_len > CapLenW'(2)) ? CapLenW'(2) : eff_len;
  assign start_region_words = RegionWordsW'(1) << (MinWordsLog2 + 32'(length));
  assign start_slot_base = SlotWordsW'(start_slot) << (MinWordsLog2 + 32'(length));
  assign start_words = (start_ref && start_fb) ? {start_region_words, 1'b0} :
      WordsW'(start_region_words);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= Idle;
      slot_q <= '0;
      done_q <= 1'b0;
      error_q <= 1'b0;
      refused_q <= 1'b0;
      release_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      error_q <= 1'b0;
      refused_q <= 1'b0;
      release_q <= 1'b0;
      case (state_q)
        Idle: begin
          if (accept) begin
            state_q <= Run;
            slot_q  <= start_slot;
          end else if (start) begin
            error_q   <= 1'b1;
            refused_q <= 1'b1;
          end
        end
        Run: begin
          if (finish) begin
            state_q <= Idle;
            done_q <= !b_error;
            error_q <= b_error;
            release_q <= 1'b1;
          end else if (b_error) begin
            state_q <= Drain;
          end
        end
        default: begin
          if (finish) begin
            state_q   <= Idle;
            error_q   <= 1'b1;
            release_q <= 1'b1;
          end
        end
      endcase
    end
  end

  assign busy = state_q != Idle;
  assign done = done_q;
  assign error = error_q;
  assign refused = refused_q;
  assign release_valid = release_q;
  assign release_slot = slot_q;

  // The end needs every response in and the read pipeline empty. The W side
  // is then idle too, because a B only follows the last beat of its burst.
  assign finish = (!burst_valid || state_q == Drain) && !aw_valid_q && !read_hold_q &&
      reserved_q == '0 &&
      (issued_q == '0 || (issued_q == IssuedW'(1) && b_fire));

  // Capture reads
  assign req_valid = read_hold_q ||
      (state_q == Run && read_left_q != '0 && reserved_q < ReservedW'(BufferWords));
  assign req.write = 1'b0;
  assign req.addr = {region_q, offset_q};
  assign req.wdata = '0;
  assign read_grant = req_valid && req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_q <= 1'b0;
      offset_q <= '0;
      slot_base_q <= '0;
      region_words_q <= '0;
      region_left_q <= '0;
      read_left_q <= '0;
      read_hold_q <= 1'b0;
    end else begin
      read_hold_q <= req_valid && !req_ready;
      if (accept) begin
        region_q <= !start_ref;
        offset_q <= start_slot_base;
        slot_base_q <= start_slot_base;
        region_words_q <= start_region_words;
        region_left_q <= start_region_words;
        read_left_q <= start_words;
      end else if (read_grant) begin
        read_left_q <= read_left_q - 1'b1;
        if (region_left_q == RegionWordsW'(1)) begin
          region_q <= 1'b1;
          offset_q <= slot_base_q;
          region_left_q <= region_words_q;
        end else begin
          offset_q <= offset_q + 1'b1;
          region_left_q <= region_left_q - 1'b1;
        end
      end
    end
  end

  // Words count against the buffer from their grant to their second beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (read_grant && !word_pop) begin
      reserved_q <= reserved_q + 1'b1;
    end else if (word_pop && !read_grant) begin
      reserved_q <= reserved_q - 1'b1;
    end
  end

  mtp_fifo #(
      .data_t(logic [CapWordW-1:0]),
      .Depth (BufferWords)
  ) u_word_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_valid),
      .in_ready (word_in_ready),
      .in_data  (rsp.rdata),
      .out_valid(word_valid),
      .out_ready(word_pop),
      .out_data (word),
      .count    (word_count)
  );

  // AW bursts
  mtp_dma_burst #(
      .BeatsW(BeatsW)
  ) u_burst (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (accept),
      .start_addr (start_addr),
      .start_beats({start_words, 1'b0}),
      .take       (aw_load),
      .valid      (burst_valid),
      .addr       (burst_addr),
      .len        (burst_len)
  );

  assign aw_load = state_q == Run && !b_error && burst_valid && (!aw_valid_q || aw_ready) &&
      issued_q < IssuedW'(MaxIssued);
  assign aw_fire = aw_valid_q && aw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
    end else if (aw_ready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_q.id <= ExportId;
      aw_q.addr <= burst_addr;
      aw_q.len <= burst_len;
      aw_q.size <= BeatSize;
      aw_q.burst <= AxiBurstIncr;
    end
  end

  assign aw = aw_q;
  assign aw_valid = aw_valid_q;

  // A burst is outstanding from its AW load to its response.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if (aw_load && !b_fire) begin
      issued_q <= issued_q + 1'b1;
    end else if (b_fire && !aw_load) begin
      issued_q <= issued_q - 1'b1;
    end
  end

  // W beats
  mtp_fifo #(
      .data_t(logic [BurstLenW-1:0]),
      .Depth (MaxIssued)
  ) u_len_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire),
      .in_ready (len_in_ready),
      .in_data  (aw_q.len[BurstLenW-1:0]),
      .out_valid(len_valid),
      .out_ready(w_fire && w_last),
      .out_data (len_head),
      .count    (len_count)
  );

  assign w_last   = beat_q == len_head;
  assign w_valid  = len_valid && (strobe_off_q || word_valid);
  assign w.data   = strobe_off_q ? '0 : (half_q ? word[CapWordW-1:HalfW] : word[HalfW-1:0]);
  assign w.strb   = strobe_off_q ? '0 : '1;
  assign w.last   = w_last;
  assign w_fire   = w_valid && w_ready;

  // After an abort the buffer is flushed, and words still in flight are dropped on arrival.
  assign word_pop = strobe_off_q ? word_valid : (w_fire && half_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      half_q <= 1'b0;
      strobe_off_q <= 1'b0;
    end else begin
      if (w_fire) begin
        beat_q <= w_last ? '0 : beat_q + 1'b1;
        half_q <= !half_q;
      end

      // A beat already waiting on W keeps its strobes.
      if (state_q == Idle) begin
        strobe_off_q <= 1'b0;
        half_q <= 1'b0;
      end else if ((b_error || state_q == Drain) && !(w_valid && !w_ready)) begin
        strobe_off_q <= 1'b1;
      end
    end
  end

  // Write responses
  assign b_ready = state_q != Idle;
  assign b_fire  = b_valid && b_ready;
  assign b_error = state_q == Run && b_fire && b.resp[1];

`ifndef SYNTHESIS
  logic [BeatsW-1:0] sva_w_credit_q;
  int unsigned sva_lens[$];
  logic sva_head_valid;
  logic [AxiLenW-1:0] sva_head_len;
  logic [AxiLenW-1:0] sva_beat_q;

  // Beats accepted on AW and not yet sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_w_credit_q <= '0;
    end else begin
      sva_w_credit_q <= sva_w_credit_q + (aw_fire ? BeatsW'(aw.len) + 1'b1 : '0) - BeatsW'(w_fire);
    end
  end

  // Shadow queue of accepted burst lengths, in AW order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_lens.delete();
      sva_beat_q <= '0;
    end else begin
      if (w_fire && sva_lens.size() != 0) begin
        if (w.last) begin
          void'(sva_lens.pop_front());
        end
        sva_beat_q <= w.last ? '0 : sva_beat_q + 1'b1;
      end
      if (aw_fire) begin
        sva_lens.push_back(int'(aw.len));
      end
    end
    sva_head_valid <= sva_lens.size() != 0;
    sva_head_len   <= (sva_lens.size() != 0) ? AxiLenW'(sva_lens[0]) : '0;
  end

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && !aw_ready |=> aw_valid && $stable(
      aw
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      w
  ));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid && !b_ready |=> b_valid && $stable(
      b
  ));

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> (aw.len <= AxiLenW'(15)) && aw.size == BeatSize && aw.burst == AxiBurstIncr &&
      aw.addr[3:0] == '0);

  a_aw_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> {1'b0, aw.addr[11:4]} + {1'b0, aw.len} < 9'd256);

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> sva_w_credit_q != '0);

  a_wlast_closes_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> sva_head_valid && w.last == (sva_beat_q == sva_head_len));

  a_bursts_closed_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == Idle |-> !sva_head_valid && sva_w_credit_q == '0 && issued_q == '0);

  a_issued_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (issued_q <= IssuedW'(MaxIssued)) && (len_count <= issued_q));

  a_no_b_without_burst :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> issued_q != '0);

  a_b_id :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> b.id == ExportId);

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!rsp_valid || word_in_ready) && (word_count <= reserved_q) &&
      (reserved_q <= ReservedW'(BufferWords)));

  a_len_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> len_in_ready);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == Idle |-> !aw_valid && !w_valid && !req_valid && reserved_q == '0);
`endif

endmodule
