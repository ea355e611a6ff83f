// Layout top for one MAC lane of the Gram accumulation, with the basis operands on a packed port
module mtp_pnr_gram_lane
  import mtp_pkg::*;
#(
    localparam int unsigned GramEntries = MaxCoefs * (MaxCoefs + 1) / 2 + 2 * MaxCoefs,
    localparam int unsigned GramSlots = (GramEntries + GramLanes - 1) / GramLanes,
    localparam int unsigned GramSlotW = $clog2(GramSlots + 1),
    localparam int unsigned GramSrcW = $clog2(MaxCoefs + 2)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          setup,
    input  logic                          table_write,
    input  logic          [GramSlotW-1:0] table_slot,
    input  logic          [ GramSrcW-1:0] table_row,
    input  logic          [ GramSrcW-1:0] table_col,
    input  mtp_iq_t       [ MaxCoefs-1:0] op_phi,
    input  mtp_iq_t                       op_u,
    input  mtp_iq_t                       op_y,
    input  logic          [GramSlotW-1:0] issue_slot,
    input  logic          [GramSlotW-1:0] lookup_slot,
    input  logic          [GramSlotW-1:0] low_slot,
    input  logic          [GramSlotW-1:0] high_slot,
    input  logic                          low_write,
    input  logic          [GramSlotW-1:0] low_write_slot,
    input  logic                          high_write,
    input  logic          [GramSlotW-1:0] high_write_slot,
    output logic signed   [     AccW-1:0] acc_re,
    output logic signed   [     AccW-1:0] acc_im,
    output logic          [ GramSrcW-1:0] row,
    output logic          [ GramSrcW-1:0] col
);

  mtp_iq_t phi_words[MaxCoefs];

  for (genvar k = 0; k < MaxCoefs; k++) begin : g_unpack
    assign phi_words[k] = op_phi[k];
  end

  mtp_adapt_gram_lane u_lane (
      .clk            (clk),
      .rst_n          (rst_n),
      .setup          (setup),
      .table_write    (table_write),
      .table_slot     (table_slot),
      .table_row      (table_row),
      .table_col      (table_col),
      .op_phi         (phi_words),
      .op_u           (op_u),
      .op_y           (op_y),
      .issue_slot     (issue_slot),
      .lookup_slot    (lookup_slot),
      .low_slot       (low_slot),
      .high_slot      (high_slot),
      .low_write      (low_write),
      .low_write_slot (low_write_slot),
      .high_write     (high_write),
      .high_write_slot(high_write_slot),
      .acc_re         (acc_re),
      .acc_im         (acc_im),
      .row            (row),
      .col            (col)
  );

endmodule
