// Types and stage offsets shared by the predistorter modules
package mtp_dpd_pkg;

  import mtp_pkg::*;

  localparam int unsigned FracW = 9;
  localparam int unsigned TermW = 23;

  // LUT address of one sample
  typedef struct packed {
    logic [LutIdxW-1:0] idx;
    logic [FracW-1:0]   frac;
  } mtp_dpd_env_t;

  // Rounded branch product of one sample
  typedef struct packed {
    logic signed [TermW-1:0] q;
    logic signed [TermW-1:0] i;
  } mtp_dpd_term_t;

  // Traffic to the other half of a wide pair, all of it from flops
  typedef struct packed {
    mtp_iq_t            composite;
    mtp_pair_t sample;
    mtp_dpd_env_t [1:0] env;
  } mtp_dpd_link_t;

  // Branch timing, in clocks after its envelope input
  localparam int unsigned BranchBankLead = 1;
  localparam int unsigned BranchSampleLead = 4;
  localparam int unsigned BranchDepth = 8;

endpackage
