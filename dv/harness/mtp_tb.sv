// Top-level testbench around mtp_dfe, or around its stand-in for the harness self-test
module mtp_tb
  import mtp_pkg::*;
#(
    parameter  int unsigned NumChains = 4,
    parameter  bit          SelfTest  = 1'b0,
    parameter  int unsigned LoopBlock = 128,
    parameter  int unsigned LoopFixed = 4,
    localparam int unsigned Ports     = NumChains * CarriersPerChain,
    localparam int unsigned Recorders = NumChains + 1,
    localparam int unsigned FileNameW = 2048
) (
    input logic clk,
    // The recorders log rst_n as data next to each sample.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Harness commands and status
    input  logic        [          3:0]       tb_cmd,
    input  logic        [         15:0]       tb_cmd_mask,
    input  logic        [         31:0]       tb_cmd_arg,
    input  logic                              tb_cmd_flag,
    input  logic        [FileNameW-1:0]       tb_file,
    input  logic        [         10:0]       tb_lb_delay,
    input  logic signed [         15:0]       tb_lb_gain_i,
    input  logic signed [         15:0]       tb_lb_gain_q,
    input  logic        [          5:0]       tb_lb_shift,
    output logic        [         31:0]       tb_cycle,
    output logic        [    Ports-1:0]       tb_play_busy,
    output logic        [    Ports-1:0][31:0] tb_play_accepted,
    output logic        [    Ports-1:0][31:0] tb_play_first,
    output logic        [Recorders-1:0]       tb_rec_busy,
    output logic        [Recorders-1:0][31:0] tb_rec_recorded,
    output logic        [Recorders-1:0][31:0] tb_rec_first,
    output logic        [         31:0]       tb_fb_first,
    output logic        [ChainIdxW-1:0]       tb_obs_sel,

    // PA loop blocks
    output logic [LoopBlock-1:0][71:0] tb_loop_out,
    output logic [         31:0]       tb_loop_count,
    input  logic [LoopBlock-1:0][63:0] tb_loop_in,
    input  logic [         31:0]       tb_loop_in_count,
    output logic                       tb_loop_active,
    output logic [         31:0]       tb_loop_late,

    // APB4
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

    // AXI4 write channels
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

    // AXI4 read channels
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

    // PA and interrupt
    output logic [NumChains-1:0]       pa_en,
    output logic [NumChains-1:0][15:0] pa_ramp,
    input  logic [NumChains-1:0]       pa_fault,
    output logic                       irq
);

  typedef enum logic [3:0] {
    CmdNone      = 4'd0,
    CmdPlayLoad  = 4'd1,
    CmdGapLoad   = 4'd2,
    CmdPlayStart = 4'd3,
    CmdRecStart  = 4'd4,
    CmdRecDump   = 4'd5,
    CmdFbLoad    = 4'd6,
    CmdNoiseLoad = 4'd7,
    CmdDropLoad  = 4'd8,
    CmdFbStart   = 4'd9,
    CmdLoop      = 4'd10
  } cmd_e;

  logic [      Ports-1:0][31:0] car_tdata;
  logic [      Ports-1:0]       car_tvalid;
  logic [      Ports-1:0]       car_tready;
  logic [  NumChains-1:0][63:0] dac_data;
  logic [  NumChains-1:0]       dac_valid;
  logic [4*FeedbackW-1:0]       fb_data;
  logic                         fb_valid;
  logic [4*FeedbackW-1:0]       source_fb_data;
  logic                         source_fb_valid;
  logic [4*FeedbackW-1:0]       loop_fb_data;
  logic                         loop_fb_valid;
  logic [  ChainIdxW-1:0]       obs_sel;
  cmd_e                         command;

  assign command = cmd_e'(tb_cmd);
  assign tb_obs_sel = obs_sel;

  // Cycle counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tb_cycle <= '0;
    else tb_cycle <= tb_cycle + 32'd1;
  end

  // Carrier players
  for (genvar p = 0; p < Ports; p++) begin : g_player
    mtp_tb_player #(
        .FileNameW(FileNameW)
    ) u_player (
        .clk           (clk),
        .rst_n         (rst_n),
        .cycle         (tb_cycle),
        .file_name     (tb_file),
        .load_samples  (command == CmdPlayLoad && tb_cmd_mask[p]),
        .load_gaps     (command == CmdGapLoad && tb_cmd_mask[p]),
        .start         (command == CmdPlayStart && tb_cmd_mask[p]),
        .repeat_samples(tb_cmd_flag),
        .count         (tb_cmd_arg),
        .tdata         (car_tdata[p]),
        .tvalid        (car_tvalid[p]),
        .tready        (car_tready[p]),
        .busy          (tb_play_busy[p]),
        .accepted      (tb_play_accepted[p]),
        .first_cycle   (tb_play_first[p])
    );
  end

  // DAC recorders, then the feedback recorder
  for (genvar c = 0; c < NumChains; c++) begin : g_dac_recorder
    mtp_tb_recorder #(
        .Width    (66),
        .FileNameW(FileNameW)
    ) u_recorder (
        .clk        (clk),
        .cycle      (tb_cycle),
        .file_name  (tb_file),
        .start      (command == CmdRecStart && tb_cmd_mask[c]),
        .on_trigger (tb_cmd_flag),
        .count      (tb_cmd_arg),
        .dump       (command == CmdRecDump && tb_cmd_mask[c]),
        .trigger    (dac_valid[c]),
        .data       ({rst_n, dac_valid[c], dac_data[c]}),
        .busy       (tb_rec_busy[c]),
        .recorded   (tb_rec_recorded[c]),
        .first_cycle(tb_rec_first[c])
    );
  end

  mtp_tb_recorder #(
      .Width    (4 * FeedbackW + 2),
      .FileNameW(FileNameW)
  ) u_fb_recorder (
      .clk        (clk),
      .cycle      (tb_cycle),
      .file_name  (tb_file),
      .start      (command == CmdRecStart && tb_cmd_mask[NumChains]),
      .on_trigger (tb_cmd_flag),
      .count      (tb_cmd_arg),
      .dump       (command == CmdRecDump && tb_cmd_mask[NumChains]),
      .trigger    (fb_valid),
      .data       ({rst_n, fb_valid, fb_data}),
      .busy       (tb_rec_busy[NumChains]),
      .recorded   (tb_rec_recorded[NumChains]),
      .first_cycle(tb_rec_first[NumChains])
  );

  // Feedback source
  mtp_tb_feedback #(
      .NumChains(NumChains),
      .FileNameW(FileNameW)
  ) u_feedback (
      .clk        (clk),
      .cycle      (tb_cycle),
      .file_name  (tb_file),
      .load_words (command == CmdFbLoad),
      .load_noise (command == CmdNoiseLoad),
      .load_drops (command == CmdDropLoad),
      .start      (command == CmdFbStart),
      .argument   (tb_cmd_arg),
      .delay      (tb_lb_delay),
      .gain_i     (tb_lb_gain_i),
      .gain_q     (tb_lb_gain_q),
      .shift      (tb_lb_shift),
      .dac_data   (dac_data),
      .dac_valid  (dac_valid),
      .obs_sel    (obs_sel),
      .fb_data    (source_fb_data),
      .fb_valid   (source_fb_valid),
      .start_cycle(tb_fb_first)
  );

  // PA loop, which takes the feedback port over while it runs
  mtp_tb_pa_loop #(
      .NumChains(NumChains),
      .Block    (LoopBlock),
      .Fixed    (LoopFixed)
  ) u_pa_loop (
      .clk           (clk),
      .start         (command == CmdLoop && tb_cmd_arg[0]),
      .stop          (command == CmdLoop && !tb_cmd_arg[0]),
      .dac_data      (dac_data),
      .dac_valid     (dac_valid),
      .obs_sel       (obs_sel),
      .block_out     (tb_loop_out),
      .block_count   (tb_loop_count),
      .block_in      (tb_loop_in),
      .block_in_count(tb_loop_in_count),
      .active        (tb_loop_active),
      .late_count    (tb_loop_late),
      .fb_data       (loop_fb_data),
      .fb_valid      (loop_fb_valid)
  );

  assign fb_data  = tb_loop_active ? loop_fb_data : source_fb_data;
  assign fb_valid = tb_loop_active ? loop_fb_valid : source_fb_valid;

  // Design under test
  if (SelfTest) begin : g_selftest
    mtp_dfe_selftest #(
        .NumChains(NumChains)
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .car_tdata    (car_tdata),
        .car_tvalid   (car_tvalid),
        .car_tready   (car_tready),
        .dac_data     (dac_data),
        .dac_valid    (dac_valid),
        .fb_data      (fb_data),
        .fb_valid     (fb_valid),
        .obs_sel      (obs_sel),
        .paddr        (paddr),
        .psel         (psel),
        .penable      (penable),
        .pwrite       (pwrite),
        .pwdata       (pwdata),
        .pstrb        (pstrb),
        .pprot        (pprot),
        .pready       (pready),
        .prdata       (prdata),
        .pslverr      (pslverr),
        .m_axi_awid   (m_axi_awid),
        .m_axi_awaddr (m_axi_awaddr),
        .m_axi_awlen  (m_axi_awlen),
        .m_axi_awsize (m_axi_awsize),
        .m_axi_awburst(m_axi_awburst),
        .m_axi_awcache(m_axi_awcache),
        .m_axi_awprot (m_axi_awprot),
        .m_axi_awvalid(m_axi_awvalid),
        .m_axi_awready(m_axi_awready),
        .m_axi_wdata  (m_axi_wdata),
        .m_axi_wstrb  (m_axi_wstrb),
        .m_axi_wlast  (m_axi_wlast),
        .m_axi_wvalid (m_axi_wvalid),
        .m_axi_wready (m_axi_wready),
        .m_axi_bid    (m_axi_bid),
        .m_axi_bresp  (m_axi_bresp),
        .m_axi_bvalid (m_axi_bvalid),
        .m_axi_bready (m_axi_bready),
        .m_axi_arid   (m_axi_arid),
        .m_axi_araddr (m_axi_araddr),
        .m_axi_arlen  (m_axi_arlen),
        .m_axi_arsize (m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arcache(m_axi_arcache),
        .m_axi_arprot (m_axi_arprot),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_rid    (m_axi_rid),
        .m_axi_rdata  (m_axi_rdata),
        .m_axi_rresp  (m_axi_rresp),
        .m_axi_rlast  (m_axi_rlast),
        .m_axi_rvalid (m_axi_rvalid),
        .m_axi_rready (m_axi_rready),
        .pa_en        (pa_en),
        .pa_ramp      (pa_ramp),
        .pa_fault     (pa_fault),
        .irq          (irq)
    );
  end else begin : g_design
    mtp_dfe #(
        .NumChains(NumChains)
    ) u_dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .car_tdata    (car_tdata),
        .car_tvalid   (car_tvalid),
        .car_tready   (car_tready),
        .dac_data     (dac_data),
        .dac_valid    (dac_valid),
        .fb_data      (fb_data),
        .fb_valid     (fb_valid),
        .obs_sel      (obs_sel),
        .paddr        (paddr),
        .psel         (psel),
        .penable      (penable),
        .pwrite       (pwrite),
        .pwdata       (pwdata),
        .pstrb        (pstrb),
        .pprot        (pprot),
        .pready       (pready),
        .prdata       (prdata),
        .pslverr      (pslverr),
        .m_axi_awid   (m_axi_awid),
        .m_axi_awaddr (m_axi_awaddr),
        .m_axi_awlen  (m_axi_awlen),
        .m_axi_awsize (m_axi_awsize),
        .m_axi_awburst(m_axi_awburst),
        .m_axi_awcache(m_axi_awcache),
        .m_axi_awprot (m_axi_awprot),
        .m_axi_awvalid(m_axi_awvalid),
        .m_axi_awready(m_axi_awready),
        .m_axi_wdata  (m_axi_wdata),
        .m_axi_wstrb  (m_axi_wstrb),
        .m_axi_wlast  (m_axi_wlast),
        .m_axi_wvalid (m_axi_wvalid),
        .m_axi_wready (m_axi_wready),
        .m_axi_bid    (m_axi_bid),
        .m_axi_bresp  (m_axi_bresp),
        .m_axi_bvalid (m_axi_bvalid),
        .m_axi_bready (m_axi_bready),
        .m_axi_arid   (m_axi_arid),
        .m_axi_araddr (m_axi_araddr),
        .m_axi_arlen  (m_axi_arlen),
        .m_axi_arsize (m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arcache(m_axi_arcache),
        .m_axi_arprot (m_axi_arprot),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_rid    (m_axi_rid),
        .m_axi_rdata  (m_axi_rdata),
        .m_axi_rresp  (m_axi_rresp),
        .m_axi_rlast  (m_axi_rlast),
        .m_axi_rvalid (m_axi_rvalid),
        .m_axi_rready (m_axi_rready),
        .pa_en        (pa_en),
        .pa_ramp      (pa_ramp),
        .pa_fault     (pa_fault),
        .irq          (irq)
    );
  end

endmodule
