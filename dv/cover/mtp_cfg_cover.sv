// Cover points of the APB error responses
module mtp_cfg_cover
  import mtp_cfg_reg_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           access,
    input logic           mapped,
    input logic           write_q,
    input logic           read_only,
    input logic           commit_write,
    input commit_result_e commit_result,
    input logic           import_write,
    input import_result_e import_result
);

  c_pslverr_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) access && !mapped);

  c_pslverr_read_only :
  cover property (@(posedge clk) disable iff (!rst_n) access && mapped && write_q && read_only);

  c_pslverr_commit_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && commit_write && commit_result == CommitPending);

  c_pslverr_commit_pulse_invalid :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && commit_write && commit_result == CommitPulseInvalid);

  c_pslverr_commit_lut_invalid :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && commit_write && commit_result == CommitLutInvalid);

  c_pslverr_import_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && import_write && import_result == ImportInFlight);

  c_pslverr_import_selected :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && import_write && import_result == ImportSelected);

  c_pslverr_import_bad_target :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && import_write && import_result == ImportBadTarget);

endmodule

bind mtp_cfg mtp_cfg_cover u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .access       (access),
    .mapped       (mapped),
    .write_q      (write_q),
    .read_only    (read_only),
    .commit_write (commit_write),
    .commit_result(commit_result),
    .import_write (import_write),
    .import_result(import_result)
);
