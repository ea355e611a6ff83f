// Testbench wrapper of mtp_cfr_stage with plain ports and a behavioural pulse memory
module tb_cfr_stage_top
  import mtp_pkg::*;
#(
    parameter int unsigned Index = 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_marker,
    input  logic [         15:0] in_i,
    input  logic [         15:0] in_q,
    input  logic [          1:0] cfg_stages,
    input  logic [         15:0] cfg_threshold,
    input  logic [          2:0] cfg_win_half,
    input  logic                 cfg_pulse_bank,
    input  logic [          6:0] cfg_pulse_half0,
    input  logic [          6:0] cfg_pulse_half1,
    output logic                 out_marker,
    output logic [         15:0] out_i,
    output logic [         15:0] out_q,
    output logic                 miss_event,
    output logic [          1:0] bank_busy,
    input  logic                 mem_wr_en,
    input  logic                 mem_wr_bank,
    input  logic [          4:0] mem_wr_row,
    input  logic [PulseRowW-1:0] mem_wr_data,
    output logic                 mem_wr_refused
);

  mtp_tx_sample_t din;
  mtp_tx_sample_t dout;
  mtp_cfr_cfg_t   cfr_cfg;

  // Fields other than the stage's own are all ones, which the stage must ignore
  always_comb begin
    cfr_cfg = '1;
    cfr_cfg.stages = cfg_stages;
    cfr_cfg.stage[Index].threshold = cfg_threshold;
    cfr_cfg.stage[Index].win_half = cfg_win_half;
    cfr_cfg.pulse_bank = cfg_pulse_bank;
    cfr_cfg.pulse_half[0] = cfg_pulse_half0;
    cfr_cfg.pulse_half[1] = cfg_pulse_half1;
  end

  assign din.marker = in_marker;
  assign din.s.i    = in_i;
  assign din.s.q    = in_q;

  logic                 rd_valid;
  logic                 rd_bank;
  logic [          4:0] rd_row;
  logic [PulseRowW-1:0] rd_data_q;
  logic                 fill_valid;
  logic                 fill_bank;
  logic [PulseRowW-1:0] fill_data_q;

  mtp_cfr_stage #(
      .Index(Index)
  ) u_stage (
      .clk            (clk),
      .rst_n          (rst_n),
      .din            (din),
      .cfr_cfg        (cfr_cfg),
      .wide           (1'b0),
      .dout           (dout),
      .miss_event     (miss_event),
      .pulse_rd_valid (rd_valid),
      .pulse_rd_bank  (rd_bank),
      .pulse_rd_row   (rd_row),
      .pulse_rd_data  (rd_data_q),
      .fill_valid     (fill_valid),
      .fill_bank      (fill_bank),
      .fill_data      (fill_data_q),
      .pulse_bank_busy(bank_busy),
      .link_out       (),
      .link_in        ('0)
  );

  assign out_marker = dout.marker;
  assign out_i      = dout.s.i;
  assign out_q      = dout.s.q;

  // Pulse memory, both banks, holding a write to a busy bank like the store does
  logic [PulseRowW-1:0] mem[2][PulseRows];

  assign mem_wr_refused = mem_wr_en && bank_busy[mem_wr_bank];

  always_ff @(posedge clk) begin
    if (mem_wr_en && !bank_busy[mem_wr_bank]) begin
      mem[mem_wr_bank][mem_wr_row] <= mem_wr_data;
    end
    if (rd_valid) begin
      rd_data_q <= mem[rd_bank][rd_row];
    end
    if (fill_valid) begin
      fill_data_q <= mem[fill_bank][0];
    end
  end

endmodule
