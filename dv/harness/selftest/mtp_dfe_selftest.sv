// Stand-in for mtp_dfe in the harness self-test
//
// It has exactly the ports of mtp_dfe. Carriers are taken on every third clock
// and each chain echoes its two carriers to its DAC port on the next clock. A
// small APB register file starts one AXI write burst and one read burst, and a
// fault field in it makes a deliberately bad write burst for the protocol checks.
module mtp_dfe_selftest
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 4
) (
    input logic clk,
    input logic rst_n,

    // Carrier inputs, port index chain * 2 + carrier
    input  logic [NumChains*CarriersPerChain-1:0][31:0] car_tdata,
    input  logic [NumChains*CarriersPerChain-1:0]       car_tvalid,
    output logic [NumChains*CarriersPerChain-1:0]       car_tready,

    // DAC ports
    output logic [NumChains-1:0][63:0] dac_data,
    output logic [NumChains-1:0]       dac_valid,

    // Observation receiver
    input  logic [4*FeedbackW-1:0] fb_data,
    input  logic                   fb_valid,
    output logic [  ChainIdxW-1:0] obs_sel,

    // APB4 subordinate
    input  logic [  ApbAddrW-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [  ApbDataW-1:0] pwdata,
    input  logic [ApbDataW/8-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [  ApbDataW-1:0] prdata,
    output logic                  pslverr,

    // AXI4 manager, write channels
    output logic [  AxiIdW-1:0] m_axi_awid,
    output logic [AxiAddrW-1:0] m_axi_awaddr,
    output logic [ AxiLenW-1:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [  AxiIdW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,

    // AXI4 manager, read channels
    output logic [  AxiIdW-1:0] m_axi_arid,
    output logic [AxiAddrW-1:0] m_axi_araddr,
    output logic [ AxiLenW-1:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [  AxiIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,

    // PA control
    output logic [NumChains-1:0]       pa_en,
    output logic [NumChains-1:0][15:0] pa_ramp,
    input  logic [NumChains-1:0]       pa_fault,

    output logic irq
);

  localparam int unsigned Ports = NumChains * CarriersPerChain;
  localparam int unsigned Registers = 8;
  localparam int unsigned IndexW = $clog2(Registers);
  localparam int unsigned ReadBeats = 16;
  localparam int unsigned LanesPerBeat = AxiDataW / ApbDataW;
  localparam logic [ApbAddrW-1:0] RegisterEnd = ApbAddrW'(4 * Registers);
  localparam logic [ApbAddrW-1:0] FeedbackCountAddr = 16'h0020;
  localparam logic [ApbAddrW-1:0] FeedbackSumAddr = 16'h0024;
  localparam logic [ApbAddrW-1:0] ProtAddr = 16'h0028;
  localparam logic [ApbAddrW-1:0] BufferBase = 16'h0100;
  localparam logic [ApbAddrW-1:0] BufferEnd = 16'h0200;
  localparam logic [AxiIdW-1:0] WriteId = 4'h3;
  localparam logic [AxiIdW-1:0] ReadId = 4'h5;

  // Register map, in words
  localparam logic [2:0] RegControl = 0;
  localparam logic [2:0] RegWriteAddrLow = 1;
  localparam logic [2:0] RegWriteAddrHigh = 2;
  localparam logic [2:0] RegReadAddrLow = 3;
  localparam logic [2:0] RegReadAddrHigh = 4;
  localparam logic [2:0] RegLength = 5;
  localparam logic [2:0] RegSeed = 6;
  localparam logic [2:0] RegStatus = 7;

  // Control fields
  localparam int unsigned WriteGoBit = 8;
  localparam int unsigned ReadGoBit = 9;
  localparam int unsigned FaultLsb = 12;

  typedef logic [LanesPerBeat-1:0][ApbDataW-1:0] beat_t;

  typedef enum logic [2:0] {
    FaultNone      = 3'd0,
    FaultEarlyLast = 3'd1,
    FaultSize      = 3'd2,
    FaultFixed     = 3'd3,
    FaultUnstable  = 3'd4,
    FaultDropValid = 3'd5
  } fault_e;

  logic                                   running;
  logic   [            1:0]               phase;
  logic                                   strobe;
  logic   [      Ports-1:0][        31:0] held;

  logic   [  Registers-1:0][ApbDataW-1:0] registers;
  logic                                   access;
  logic                                   waited;
  logic                                   in_registers;
  logic                                   in_buffer;
  logic                                   in_extra;
  logic   [           31:0]               feedback_count;
  logic   [FeedbackW*2-1:0]               feedback_sum;
  logic   [            2:0]               last_prot;
  logic                                   apb_error;
  logic                                   apb_done;
  logic   [   ApbDataW-1:0]               read_value;
  logic   [     IndexW-1:0]               register_index;
  logic   [   ApbDataW-1:0]               write_mask;
  fault_e                                 fault;
  logic                                   write_go;
  logic                                   read_go;

  logic                                   w_active;
  logic   [    AxiLenW-1:0]               w_beat;
  logic   [    AxiLenW-1:0]               w_length;
  logic   [           31:0]               w_base;
  logic   [           31:0]               scramble;
  logic                                   aw_pending;
  logic                                   aw_waited;
  logic                                   b_done;
  logic   [            1:0]               b_resp;
  logic                                   ar_pending;
  logic   [    AxiLenW-1:0]               r_length;
  logic   [      AxiLenW:0]               r_beat;
  logic                                   r_done;
  logic   [            1:0]               r_resp;
  logic                                   r_last_error;
  logic                                   id_error;
  beat_t  [  ReadBeats-1:0]               read_buffer;
  beat_t                                  write_words;

  // Carrier strobe, every third clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      phase   <= '0;
    end else begin
      running <= 1'b1;
      phase   <= (phase == 2'd2) ? 2'd0 : phase + 2'd1;
    end
  end

  assign strobe = running && phase == 2'd0;
  assign car_tready = {Ports{strobe}};

  // Carrier echo, zero for a missed sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held      <= '0;
      dac_valid <= '0;
    end else begin
      dac_valid <= {NumChains{strobe}};
      if (strobe) begin
        for (int unsigned p = 0; p < Ports; p++) held[p] <= car_tvalid[p] ? car_tdata[p] : '0;
      end
    end
  end

  for (genvar c = 0; c < NumChains; c++) begin : g_dac
    assign dac_data[c] = {held[2*c+1], held[2*c]};
  end

  // APB decode, one wait state where paddr[2] is set
  assign access = psel && penable;
  assign in_registers = paddr < RegisterEnd;
  assign in_buffer = paddr >= BufferBase && paddr < BufferEnd;
  assign in_extra = paddr == FeedbackCountAddr || paddr == FeedbackSumAddr || paddr == ProtAddr;
  assign register_index = paddr[2+:IndexW];
  assign apb_error = paddr[1:0] != 2'b00
                   || (pwrite ? !in_registers || register_index == RegStatus
                              : !(in_registers || in_buffer || in_extra));
  assign pready = running && access && (!paddr[2] || waited);
  assign pslverr = pready && apb_error;
  assign apb_done = pready && !apb_error;

  always_comb begin
    read_value = '0;
    if (in_registers) begin
      read_value = (register_index == RegStatus) ? {
        13'd0,
        aw_pending,
        ar_pending,
        w_active,
        r_beat[7:0],
        id_error,
        r_last_error,
        r_resp,
        r_done,
        b_resp,
        b_done
      } : registers[register_index];
    end else if (in_buffer) begin
      read_value = read_buffer[paddr[7:4]][paddr[3:2]];
    end else if (paddr == FeedbackCountAddr) begin
      read_value = feedback_count;
    end else if (paddr == FeedbackSumAddr) begin
      read_value = ApbDataW'(feedback_sum);
    end else if (paddr == ProtAddr) begin
      read_value = ApbDataW'(last_prot);
    end
  end

  assign prdata = (pready && !pwrite) ? read_value : '0;

  for (genvar b = 0; b < ApbDataW / 8; b++) begin : g_mask
    assign write_mask[8*b+:8] = {8{pstrb[b]}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited    <= 1'b0;
      registers <= '0;
    end else begin
      waited <= access && !pready;
      if (apb_done && pwrite) begin
        registers[register_index] <= (registers[register_index] & ~write_mask)
                                   | (pwdata & write_mask);
      end
    end
  end

  // Feedback count and checksum, pprot of the last write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feedback_count <= '0;
      feedback_sum   <= '0;
      last_prot      <= '0;
    end else begin
      if (fb_valid) begin
        feedback_count <= feedback_count + 32'd1;
        feedback_sum   <= feedback_sum ^ fb_data[2*FeedbackW-1:0] ^ fb_data[4*FeedbackW-1:2*FeedbackW];
      end
      if (apb_done && pwrite) last_prot <= pprot;
    end
  end

  assign write_go = apb_done && pwrite && register_index == RegControl
                 && pstrb[1] && pwdata[WriteGoBit];
  assign read_go = apb_done && pwrite && register_index == RegControl
                && pstrb[1] && pwdata[ReadGoBit];
  assign fault = fault_e'(registers[RegControl][FaultLsb+:3]);
  assign obs_sel = registers[RegControl][ChainIdxW-1:0];

  // PA pins and interrupt
  assign pa_en = ~pa_fault;
  for (genvar c = 0; c < NumChains; c++) begin : g_pa
    assign pa_ramp[c] = pa_fault[c] ? 16'd0 : registers[RegSeed][15:0];
  end
  assign irq = b_done || r_done;

  // Write burst, with W ahead of AW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_active   <= 1'b0;
      w_beat     <= '0;
      w_length   <= '0;
      w_base     <= '0;
      scramble   <= '0;
      aw_pending <= 1'b0;
      aw_waited  <= 1'b0;
      b_done     <= 1'b0;
      b_resp     <= '0;
    end else begin
      scramble <= scramble + 32'h9e37_79b9;
      if (write_go) begin
        w_active <= 1'b1;
        w_beat   <= '0;
        w_length <= registers[RegLength][AxiLenW-1:0];
        w_base   <= registers[RegSeed];
        b_done   <= 1'b0;
      end else if (m_axi_wvalid && m_axi_wready) begin
        w_beat <= w_beat + 1'b1;
        if (w_beat == 0) aw_pending <= 1'b1;
        if (w_beat == w_length) w_active <= 1'b0;
      end

      aw_waited <= m_axi_awvalid && !m_axi_awready;
      if (m_axi_awvalid && m_axi_awready) aw_pending <= 1'b0;
      else if (fault == FaultDropValid && aw_waited) aw_pending <= 1'b0;

      if (m_axi_bvalid && m_axi_bready) begin
        b_done <= 1'b1;
        b_resp <= m_axi_bresp;
      end
    end
  end

  assign m_axi_awid = WriteId;
  assign m_axi_awaddr = {registers[RegWriteAddrHigh][AxiAddrW-33:0], registers[RegWriteAddrLow]};
  assign m_axi_awlen = w_length;
  assign m_axi_awsize = (fault == FaultSize) ? 3'd3 : 3'd4;
  assign m_axi_awburst = (fault == FaultFixed) ? 2'b00 : AxiBurstIncr;
  assign m_axi_awcache = '0;
  assign m_axi_awprot = '0;
  assign m_axi_awvalid = aw_pending;
  assign m_axi_wvalid = w_active;
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = (fault == FaultEarlyLast) ? w_beat + 1'b1 == w_length : w_beat == w_length;
  assign m_axi_bready = running;

  // Beat k carries the words base + 4k to base + 4k + 3, lowest lane first
  for (genvar word = 0; word < LanesPerBeat; word++) begin : g_write_word
    assign write_words[word] = w_base + 32'({w_beat, 2'(word)});
  end

  assign m_axi_wdata = {
    write_words[3:1], write_words[0] ^ (fault == FaultUnstable ? scramble : '0)
  };

  // Read burst into the buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_pending   <= 1'b0;
      r_length     <= '0;
      r_beat       <= '0;
      r_done       <= 1'b0;
      r_resp       <= '0;
      r_last_error <= 1'b0;
      id_error     <= 1'b0;
    end else begin
      if (read_go) begin
        ar_pending   <= 1'b1;
        r_length     <= registers[RegLength][8+:AxiLenW];
        r_beat       <= '0;
        r_done       <= 1'b0;
        r_resp       <= '0;
        r_last_error <= 1'b0;
      end else if (m_axi_arvalid && m_axi_arready) begin
        ar_pending <= 1'b0;
      end

      if (m_axi_rvalid && m_axi_rready) begin
        r_beat <= r_beat + 1'b1;
        r_resp <= r_resp | m_axi_rresp;
        if (m_axi_rlast != (r_beat == {1'b0, r_length})) r_last_error <= 1'b1;
        if (m_axi_rlast) r_done <= 1'b1;
        if (m_axi_rid != ReadId) id_error <= 1'b1;
      end
      if (m_axi_bvalid && m_axi_bready && m_axi_bid != WriteId) id_error <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready && r_beat < (AxiLenW + 1)'(ReadBeats))
      read_buffer[r_beat[3:0]] <= beat_t'(m_axi_rdata);
  end

  assign m_axi_arid = ReadId;
  assign m_axi_araddr = {registers[RegReadAddrHigh][AxiAddrW-33:0], registers[RegReadAddrLow]};
  assign m_axi_arlen = r_length;
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = AxiBurstIncr;
  assign m_axi_arcache = '0;
  assign m_axi_arprot = '0;
  assign m_axi_arvalid = ar_pending;
  assign m_axi_rready = running;

endmodule
