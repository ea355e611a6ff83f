// Adaptation reader of the capture memory. It reads the words that cover one
// range of reference samples and one range of feedback samples, keeps several
// reads in flight against a small word FIFO per region, and hands the samples
// out one at a time in capture order. A flush stops new reads, drops every
// response still to come and empties the FIFOs, but a request that is already
// raised stays up until it is granted, as the memory port requires.
module mtp_align_reader
  import mtp_pkg::*;
  import mtp_align_pkg::*;
#(
    parameter type req_t = mtp_cap_req_t,
    parameter type rsp_t = mtp_cap_rsp_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic                      flush,
    input  logic    [RegionAddrW-1:0] base,
    input  logic    [     IndexW-1:0] ref_first,
    input  logic    [     IndexW-1:0] ref_last,
    input  logic    [     IndexW-1:0] fb_first,
    input  logic    [     IndexW-1:0] fb_last,
    output logic                      req_valid,
    input  logic                      req_ready,
    output req_t                      req,
    input  logic                      rsp_valid,
    input  rsp_t                      rsp,
    output logic                      ref_valid,
    output mtp_iq_t                   ref_sample,
    input  logic                      ref_pop,
    output logic                      ref_done,
    output logic                      fb_valid,
    output mtp_iq_t                   fb_sample,
    output logic                      fb_is_last,
    input  logic                      fb_pop,
    output logic                      idle
);

  localparam int unsigned Regions = 2;
  localparam int unsigned RegionRef = 0;
  localparam int unsigned RegionFb = 1;
  localparam int unsigned WordDepth = 4;
  localparam int unsigned LevelW = $clog2(WordDepth + 1);
  localparam logic [LevelW-1:0] FullLevel = LevelW'(WordDepth);
  localparam int unsigned SampleBits = 32;

  typedef logic [CapWordW-1:0] word_t;

  logic [IndexW-1:0] first[Regions];
  logic [IndexW-1:0] last[Regions];

  // Request register
  logic req_valid_q;
  logic req_region_q;
  logic [RegionAddrW-1:0] req_word_q;
  logic grant;
  logic can_load;

  // Per-region state
  logic [RegionAddrW-1:0] next_word_q[Regions];
  logic [RegionAddrW-1:0] last_word_q[Regions];
  logic [Regions-1:0] more_q;
  logic [LevelW-1:0] inflight_q[Regions];
  logic [LevelW-1:0] level[Regions];
  logic [LevelW:0] occupancy[Regions];
  logic [Regions-1:0] eligible;
  logic [Regions-1:0] load;
  logic [Regions-1:0] returned;
  logic [Regions-1:0] push;
  logic [Regions-1:0] room;
  logic [Regions-1:0] word_valid;
  logic [Regions-1:0] word_pop;
  logic [Regions-1:0] sample_valid;
  logic [Regions-1:0] sample_pop;
  logic [Regions-1:0] sample_last;
  logic [Regions-1:0] active_q;
  logic [IndexW-1:0] index_q[Regions];
  logic [IndexW-1:0] last_index_q[Regions];
  word_t head[Regions];
  mtp_iq_t sample[Regions];
  logic pick_fb;

  // Response tags, one per cycle of the read latency
  logic [CapReadLatency-1:0] tag_valid_q;
  logic [CapReadLatency-1:0] tag_region_q;

  assign first[RegionRef] = ref_first;
  assign first[RegionFb] = fb_first;
  assign last[RegionRef] = ref_last;
  assign last[RegionFb] = fb_last;

  assign grant = req_valid_q && req_ready;
  assign can_load = !req_valid_q || req_ready;

  for (genvar r = 0; r < Regions; r++) begin : g_region
    logic [RegionAddrW-1:0] first_word_index;
    logic [RegionAddrW-1:0] last_word_index;

    assign first_word_index = first[r][IndexW-1:WordPosW];
    assign last_word_index = last[r][IndexW-1:WordPosW];

    assign occupancy[r] = {1'b0, level[r]} + {1'b0, inflight_q[r]};
    assign eligible[r] = more_q[r] && !flush && (occupancy[r] < (LevelW + 1)'(FullLevel));
    assign returned[r] = tag_valid_q[CapReadLatency-1] && (tag_region_q[CapReadLatency-1] == r);
    assign push[r] = returned[r] && !flush;

    // Word issue
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        more_q[r] <= 1'b0;
        inflight_q[r] <= '0;
        next_word_q[r] <= '0;
        last_word_q[r] <= '0;
      end else begin
        if (start) begin
          more_q[r] <= 1'b1;
          next_word_q[r] <= base + first_word_index;
          last_word_q[r] <= base + last_word_index;
        end else if (flush) begin
          more_q[r] <= 1'b0;
        end else if (load[r]) begin
          next_word_q[r] <= next_word_q[r] + 1'b1;
          if (next_word_q[r] == last_word_q[r]) begin
            more_q[r] <= 1'b0;
          end
        end
        inflight_q[r] <= inflight_q[r] + LevelW'(load[r]) - LevelW'(returned[r]);
      end
    end

    mtp_fifo #(
        .data_t(word_t),
        .Depth (WordDepth)
    ) u_words (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push[r]),
        .in_ready (room[r]),
        .in_data  (rsp.rdata),
        .out_valid(word_valid[r]),
        .out_ready(word_pop[r] || flush),
        .out_data (head[r]),
        .count    (level[r])
    );

    // Sample unpacking
    assign sample[r] = head[r][index_q[r][WordPosW-1:0]*SampleBits+:SampleBits];
    assign sample_valid[r] = active_q[r] && word_valid[r];
    assign sample_last[r] = index_q[r] == last_index_q[r];
    assign word_pop[r] = sample_pop[r] && (sample_last[r] || (&index_q[r][WordPosW-1:0]));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q[r] <= 1'b0;
        index_q[r] <= '0;
        last_index_q[r] <= '0;
      end else if (start) begin
        active_q[r] <= 1'b1;
        index_q[r] <= first[r];
        last_index_q[r] <= last[r];
      end else if (flush) begin
        active_q[r] <= 1'b0;
      end else if (sample_pop[r]) begin
        index_q[r] <= index_q[r] + 1'b1;
        if (sample_last[r]) begin
          active_q[r] <= 1'b0;
        end
      end
    end
  end

  // Region choice, the emptier one first
  assign pick_fb = eligible[RegionFb] && (!eligible[RegionRef] || (occupancy[RegionFb] < occupancy[RegionRef]));
  assign load[RegionFb] = can_load && pick_fb;
  assign load[RegionRef] = can_load && eligible[RegionRef] && !pick_fb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q  <= 1'b0;
      req_region_q <= 1'b0;
      req_word_q   <= '0;
    end else if (can_load) begin
      req_valid_q <= |load;
      if (|load) begin
        req_region_q <= pick_fb;
        req_word_q   <= pick_fb ? next_word_q[RegionFb] : next_word_q[RegionRef];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q  <= '0;
      tag_region_q <= '0;
    end else begin
      tag_valid_q  <= {tag_valid_q[CapReadLatency-2:0], grant};
      tag_region_q <= {tag_region_q[CapReadLatency-2:0], req_region_q};
    end
  end

  always_comb begin
    req = '0;
    req.write = 1'b0;
    req.addr = {req_region_q, req_word_q};
  end
  assign req_valid = req_valid_q;

  assign ref_valid = sample_valid[RegionRef];
  assign ref_sample = sample[RegionRef];
  assign ref_done = !active_q[RegionRef];
  assign sample_pop[RegionRef] = ref_pop;
  assign fb_valid = sample_valid[RegionFb];
  assign fb_sample = sample[RegionFb];
  assign fb_is_last = sample_last[RegionFb];
  assign sample_pop[RegionFb] = fb_pop;

  assign idle = !req_valid_q && !(|tag_valid_q) && (level[RegionRef] == '0) && (level[RegionFb] == '0)
      && (inflight_q[RegionRef] == '0) && (inflight_q[RegionFb] == '0);

`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == tag_valid_q[CapReadLatency-1]);

  a_ref_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ref_pop |-> ref_valid);

  a_fb_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fb_pop |-> fb_valid);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) |push |-> &(room | ~push));

  a_ref_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy[RegionRef] <= (LevelW + 1)'(FullLevel));

  a_fb_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy[RegionFb] <= (LevelW + 1)'(FullLevel));

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle && !flush);

  a_range_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (ref_first <= ref_last) && (fb_first <= fb_last));
`endif

endmodule
