// Link between the two CFR halves of a wide pair
package mtp_cfr_pkg;
  import mtp_pkg::*;

  localparam int unsigned CfrSumW = 21;

  typedef struct packed {
    logic [31:0]               power;
    mtp_iq_t                   scale;
    logic signed [CfrSumW-1:0] cross_i;
    logic signed [CfrSumW-1:0] cross_q;
    logic [CfrGenerators-1:0]  alloc;
  } mtp_cfr_stage_link_t;

  typedef struct packed {mtp_cfr_stage_link_t [CfrStages-1:0] stage;} mtp_cfr_link_t;

endpackage
