// Testbench wrapper of a wide pair: the lead and partner stage linked as the chain top links them
module tb_cfr_stage_pair_top
  import mtp_pkg::*;
  import mtp_cfr_pkg::*;
#(
    parameter int unsigned Index = 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_marker,
    input  logic [         15:0] in0_i,
    input  logic [         15:0] in0_q,
    input  logic [         15:0] in1_i,
    input  logic [         15:0] in1_q,
    input  logic                 cfg_wide,
    input  logic [          1:0] cfg_stages,
    input  logic [         15:0] cfg_threshold,
    input  logic [          2:0] cfg_win_half,
    input  logic                 cfg_pulse_bank,
    input  logic [          6:0] cfg_pulse_half0,
    input  logic [          6:0] cfg_pulse_half1,
    output logic                 out_marker,
    output logic [         15:0] out0_i,
    output logic [         15:0] out0_q,
    output logic [         15:0] out1_i,
    output logic [         15:0] out1_q,
    output logic                 miss0_event,
    output logic                 miss1_event,
    output logic [          1:0] bank0_busy,
    output logic [          1:0] bank1_busy,
    input  logic                 mem_wr_en,
    input  logic                 mem_wr_half,
    input  logic                 mem_wr_bank,
    input  logic [          4:0] mem_wr_row,
    input  logic [PulseRowW-1:0] mem_wr_data,
    output logic                 mem_wr_refused
);

  mtp_cfr_cfg_t cfr_cfg;

  always_comb begin
    cfr_cfg = '1;
    cfr_cfg.stages = cfg_stages;
    cfr_cfg.stage[Index].threshold = cfg_threshold;
    cfr_cfg.stage[Index].win_half = cfg_win_half;
    cfr_cfg.pulse_bank = cfg_pulse_bank;
    cfr_cfg.pulse_half[0] = cfg_pulse_half0;
    cfr_cfg.pulse_half[1] = cfg_pulse_half1;
  end

  mtp_tx_sample_t            din    [2];
  mtp_tx_sample_t            dout   [2];
  logic                      miss   [2];
  logic                [1:0] busy   [2];
  mtp_cfr_stage_link_t       link   [2];
  logic                      refused[2];

  assign din[0].marker = in_marker;
  assign din[0].s.i    = in0_i;
  assign din[0].s.q    = in0_q;
  assign din[1].marker = in_marker;
  assign din[1].s.i    = in1_i;
  assign din[1].s.q    = in1_q;

  // Both halves with their own pulse memory
  for (genvar h = 0; h < 2; h++) begin : g_half
    logic                 rd_valid;
    logic                 rd_bank;
    logic [          4:0] rd_row;
    logic [PulseRowW-1:0] rd_data_q;
    logic                 fill_valid;
    logic                 fill_bank;
    logic [PulseRowW-1:0] fill_data_q;
    logic [PulseRowW-1:0] mem         [2][PulseRows];
    logic                 write;

    mtp_cfr_stage #(
        .Index  (Index),
        .Partner(h == 1)
    ) u_stage (
        .clk            (clk),
        .rst_n          (rst_n),
        .din            (din[h]),
        .cfr_cfg        (cfr_cfg),
        .wide           (cfg_wide),
        .dout           (dout[h]),
        .miss_event     (miss[h]),
        .pulse_rd_valid (rd_valid),
        .pulse_rd_bank  (rd_bank),
        .pulse_rd_row   (rd_row),
        .pulse_rd_data  (rd_data_q),
        .fill_valid     (fill_valid),
        .fill_bank      (fill_bank),
        .fill_data      (fill_data_q),
        .pulse_bank_busy(busy[h]),
        .link_out       (link[h]),
        .link_in        (link[1-h])
    );

    assign write      = mem_wr_en && mem_wr_half == 1'(h);
    assign refused[h] = write && busy[h][mem_wr_bank];

    always_ff @(posedge clk) begin
      if (write && !busy[h][mem_wr_bank]) begin
        mem[mem_wr_bank][mem_wr_row] <= mem_wr_data;
      end
      if (rd_valid) begin
        rd_data_q <= mem[rd_bank][rd_row];
      end
      if (fill_valid) begin
        fill_data_q <= mem[fill_bank][0];
      end
    end
  end

  assign out_marker     = dout[0].marker;
  assign out0_i         = dout[0].s.i;
  assign out0_q         = dout[0].s.q;
  assign out1_i         = dout[1].s.i;
  assign out1_q         = dout[1].s.q;
  assign miss0_event    = miss[0];
  assign miss1_event    = miss[1];
  assign bank0_busy     = busy[0];
  assign bank1_busy     = busy[1];
  assign mem_wr_refused = refused[0] || refused[1];

endmodule
