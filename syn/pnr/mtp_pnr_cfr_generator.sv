// Layout top for one CFR pulse generator of a partner, the larger kind, with the row-0
// copies on one packed port
module mtp_pnr_cfr_generator
  import mtp_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [            2:0] slot,
    input  logic                          alloc,
    input  logic                          alloc_lane,
    input  logic                          alloc_bank,
    input  logic        [ PulseHalfW-1:0] alloc_length,
    input  logic                          alloc_hit,
    input  mtp_iq_t                       alloc_scale,
    output logic                          free,
    input  logic        [2*PulseRowW-1:0] row0_copy,
    output logic                          rd_req,
    output logic                          rd_bank,
    output logic        [            4:0] rd_row,
    input  logic        [  PulseRowW-1:0] rd_data,
    output logic signed [           17:0] out_i,
    output logic signed [           17:0] out_q,
    output logic                          out_cross,
    output logic        [            1:0] bank_use
);

  logic [PulseRowW-1:0] row0_copy_rows[2];

  assign row0_copy_rows[0] = row0_copy[0+:PulseRowW];
  assign row0_copy_rows[1] = row0_copy[PulseRowW+:PulseRowW];

  mtp_cfr_generator #(
      .Index  (0),
      .Lead   (23),
      .RdLag  (2),
      .Partner(1'b1)
  ) u_gen (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot        (slot),
      .alloc       (alloc),
      .alloc_lane  (alloc_lane),
      .alloc_bank  (alloc_bank),
      .alloc_length(alloc_length),
      .alloc_hit   (alloc_hit),
      .alloc_scale (alloc_scale),
      .free        (free),
      .row0_copy   (row0_copy_rows),
      .rd_req      (rd_req),
      .rd_bank     (rd_bank),
      .rd_row      (rd_row),
      .rd_data     (rd_data),
      .out_i       (out_i),
      .out_q       (out_q),
      .out_cross   (out_cross),
      .bank_use    (bank_use)
  );

endmodule
