// Formal harness of capture slot ownership over the observation path and the capture memory.
module mtp_fv_cap_slots
  import mtp_pkg::*;
#(
    parameter int unsigned NumChains = 1
) (
    input logic                          clk,
    input mtp_obs_cfg_t                  obs_cfg,
    input mtp_arb_cfg_t                  arb_cfg,
    input logic                          cap_start,
    input logic         [ChainIdxW-1:0]  cap_chain,
    input mtp_tx_pair_t [  NumChains-1:0] ref_pairs,
    input logic         [4*FeedbackW-1:0] fb_data,
    input logic                          fb_valid,
    input logic                          adapt_req_valid,
    input mtp_cap_req_t                  adapt_req,
    input logic                          exp_req_valid,
    input mtp_cap_req_t                  exp_req,
    input logic                          hold_release_valid,
    input logic         [ CapSlotW-1:0]  hold_release_slot,
    input logic                          exp_acquire_valid,
    input logic         [ CapSlotW-1:0]  exp_acquire_slot,
    input logic                          exp_release_request,
    input logic         [ CapSlotW-1:0]  exp_release_slot
);

  localparam int unsigned SlotWordsW = 8;
  localparam int unsigned RegionW = CapAddrW - 1;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Design
  logic                ref_push_valid;
  mtp_cap_req_t        ref_push;
  logic                fb_push_valid;
  mtp_cap_req_t        fb_push;
  logic [         2:0] ref_level;
  logic [         2:0] fb_level;
  logic                alloc_valid;
  logic                alloc_ok;
  logic [CapSlotW-1:0] alloc_slot;
  logic                cap_end_valid;
  logic [CapSlotW-1:0] cap_end_slot;
  logic                cap_end_keep;
  logic                exp_acquire_ok;
  logic                exp_release_valid;
  logic [CapSlots-1:0] slot_free;
  logic [ CapLenW-1:0] eff_len;

  mtp_obs #(
      .NumChains(NumChains)
  ) u_obs (
      .clk           (clk),
      .rst_n         (rst_n),
      .obs_cfg       (obs_cfg),
      .cap_start     (cap_start),
      .cap_chain     (cap_chain),
      .ref_pairs     (ref_pairs),
      .fb_data       (fb_data),
      .fb_valid      (fb_valid),
      .obs_sel       (),
      .ref_push_valid(ref_push_valid),
      .ref_push      (ref_push),
      .fb_push_valid (fb_push_valid),
      .fb_push       (fb_push),
      .ref_level     (ref_level),
      .fb_level      (fb_level),
      .alloc_valid   (alloc_valid),
      .alloc_ok      (alloc_ok),
      .alloc_slot    (alloc_slot),
      .cap_end_valid (cap_end_valid),
      .cap_end_slot  (cap_end_slot),
      .cap_end_keep  (cap_end_keep),
      .eff_len       (eff_len),
      .cap_busy      (),
      .cap_done      (),
      .cap_fail      (),
      .cap_discard   (),
      .cap_slot      (),
      .cap_sat_count (),
      .cap_drop_count(),
      .cap_ref_power (),
      .cap_fb_power  (),
      .cap_flat      ()
  );

  mtp_cap u_cap (
      .clk               (clk),
      .rst_n             (rst_n),
      .arb_cfg           (arb_cfg),
      .cap_len           (obs_cfg.cap_len),
      .ref_push_valid    (ref_push_valid),
      .ref_push          (ref_push),
      .fb_push_valid     (fb_push_valid),
      .fb_push           (fb_push),
      .ref_level         (ref_level),
      .fb_level          (fb_level),
      .adapt_req_valid   (adapt_req_valid),
      .adapt_req_ready   (),
      .adapt_req         (adapt_req),
      .adapt_rsp_valid   (),
      .adapt_rsp         (),
      .exp_req_valid     (exp_req_valid),
      .exp_req_ready     (),
      .exp_req           (exp_req),
      .exp_rsp_valid     (),
      .exp_rsp           (),
      .alloc_valid       (alloc_valid),
      .alloc_ok          (alloc_ok),
      .alloc_slot        (alloc_slot),
      .cap_end_valid     (cap_end_valid),
      .cap_end_slot      (cap_end_slot),
      .cap_end_keep      (cap_end_keep),
      .hold_release_valid(hold_release_valid),
      .hold_release_slot (hold_release_slot),
      .exp_acquire_valid (exp_acquire_valid),
      .exp_acquire_slot  (exp_acquire_slot),
      .exp_acquire_ok    (exp_acquire_ok),
      .exp_release_valid (exp_release_valid),
      .exp_release_slot  (exp_release_slot),
      .slot_free         (slot_free),
      .eff_len           (eff_len)
  );

  // Owners as the interface events give them
  // Each slot also keeps the length it was allocated at, so that a slot of an old length
  // that is still owned is checked against its own words after a length change.
  logic [CapSlots-1:0] capture_owner = '0;
  logic [CapSlots-1:0] holder_owner = '0;
  logic [CapSlots-1:0] export_owner = '0;
  logic [ CapLenW-1:0] slot_len      [CapSlots];
  logic [CapSlots-1:0] exists;
  logic                acquire_allowed;
  logic [CapSlots-1:0] length_kept;

  initial begin
    for (int s = 0; s < CapSlots; s++) begin
      slot_len[s] = '0;
    end
  end

  always_comb begin
    for (int s = 0; s < CapSlots; s++) begin
      exists[s] = s < (CapSlots >> eff_len);
    end
  end

  always_comb begin
    for (int s = 0; s < CapSlots; s++) begin
      length_kept[s] = !(capture_owner[s] || holder_owner[s] || export_owner[s]) ||
          slot_len[s] == eff_len;
    end
  end

  assign acquire_allowed = exists[exp_acquire_slot] && holder_owner[exp_acquire_slot] &&
      !export_owner[exp_acquire_slot];

  // The export releases only a slot it owns
  assign exp_release_valid = exp_release_request && export_owner[exp_release_slot];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (alloc_valid && alloc_ok) begin
        capture_owner[alloc_slot] <= 1'b1;
        slot_len[alloc_slot] <= eff_len;
      end
      if (cap_end_valid) begin
        capture_owner[cap_end_slot] <= 1'b0;
      end
      if (hold_release_valid) begin
        holder_owner[hold_release_slot] <= 1'b0;
      end
      if (cap_end_valid && cap_end_keep) begin
        holder_owner[cap_end_slot] <= 1'b1;
      end
      if (exp_release_valid) begin
        export_owner[exp_release_slot] <= 1'b0;
      end
      if (exp_acquire_valid && acquire_allowed) begin
        export_owner[exp_acquire_slot] <= 1'b1;
      end
    end
  end

  // Words written into the memory
  logic                 write_valid;
  logic [ CapAddrW-1:0] write_addr;
  logic [  RegionW-1:0] write_offset;
  logic [CapSlots-1:0] write_hits;

  assign write_valid  = u_cap.access_valid_q && u_cap.access_write_q;
  assign write_addr   = u_cap.access_addr_q;
  assign write_offset = write_addr[RegionW-1:0];

  always_comb begin
    for (int s = 0; s < CapSlots; s++) begin
      write_hits[s] = (32'(write_offset) >> (SlotWordsW + 32'(slot_len[s]))) == s;
    end
  end

  // Induction helpers
  // These tie the owner model to the slot flags and the writer counters to the capture in
  // progress, which is what makes the properties inductive at a small depth.
  localparam logic [2:0] StRun = 3'd3;
  localparam logic [2:0] StFlush = 3'd4;
  localparam logic [2:0] StDiscard = 3'd5;
  localparam int unsigned FifoDepth = 4;

  logic [         2:0] state;
  logic                capturing;
  logic [CapSlotW-1:0] slot;
  logic [ CapLenW-1:0] len;
  logic [        31:0] pairs_taken;
  logic [        31:0] pairs_in_flight;
  logic [        31:0] pairs_total;
  logic [         4:0] flush_count;
  logic [FifoDepth-1:0] ref_entry_ok;
  logic [FifoDepth-1:0] fb_entry_ok;

  function automatic logic in_slot(logic [CapAddrW-1:0] addr, logic [CapSlotW-1:0] slot_index,
                                   logic [CapLenW-1:0] length);
    return (32'(addr[RegionW-1:0]) >> (SlotWordsW + 32'(length))) == 32'(slot_index);
  endfunction

  assign state = u_obs.state_q;
  assign capturing = state == StRun || state == StFlush || state == StDiscard;
  assign slot = u_obs.slot_q;
  assign len = u_obs.len_q;
  assign flush_count = u_obs.flush_count_q;
  assign pairs_in_flight = 32'(u_obs.take_s1) + 32'(u_obs.take_s2) + 32'(u_obs.take_s3);
  assign pairs_taken = 4 * 32'(u_obs.word_count_q) + 32'(u_obs.pack_pos_q) + pairs_in_flight;
  assign pairs_total = 32'd1024 << len;

  for (genvar i = 0; i < FifoDepth; i++) begin : g_entry
    logic [1:0] ref_age;
    logic [1:0] fb_age;

    assign ref_age = 2'(i) - u_cap.u_ref_fifo.read_ptr_q;
    assign fb_age  = 2'(i) - u_cap.u_fb_fifo.read_ptr_q;
    assign ref_entry_ok[i] = 32'(ref_age) >= 32'(u_cap.u_ref_fifo.count_q) ||
        (!u_cap.u_ref_fifo.entries[i].addr[RegionW] &&
         in_slot(u_cap.u_ref_fifo.entries[i].addr, slot, len));
    assign fb_entry_ok[i] = 32'(fb_age) >= 32'(u_cap.u_fb_fifo.count_q) ||
        (u_cap.u_fb_fifo.entries[i].addr[RegionW] &&
         in_slot(u_cap.u_fb_fifo.entries[i].addr, slot, len));
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      model_capture : assert (capture_owner == u_cap.u_slots.capture_q);
      model_holder : assert (holder_owner == u_cap.u_slots.hold_q);
      model_export : assert (export_owner == u_cap.u_slots.export_q);
      owners_exist : assert (((capture_owner | holder_owner | export_owner) & ~exists) == '0);
      capture_apart : assert ((capture_owner & (holder_owner | export_owner)) == '0);
      eff_len_range : assert (eff_len <= 2'd2);
      state_range : assert (state <= StDiscard);
      capture_flag : assert (capturing == (capture_owner != '0));
      capture_slot : assert (!capturing || (capture_owner[slot] && len == eff_len));
      run_pairs :
      assert (state != StRun || (32'(u_obs.pair_count_q) < pairs_total &&
          pairs_taken == 32'(u_obs.pair_count_q) &&
          u_obs.take_s1 == (u_obs.pair_count_q >= 12'd1) &&
          u_obs.take_s2 == (u_obs.pair_count_q >= 12'd2) &&
          u_obs.take_s3 == (u_obs.pair_count_q >= 12'd3)));
      flush_pairs :
      assert (state != StFlush || (pairs_taken == pairs_total &&
          u_obs.take_s1 == (flush_count == 5'd0) && u_obs.take_s2 == (flush_count <= 5'd1) &&
          u_obs.take_s3 == (flush_count <= 5'd2)));
      idle_pairs :
      assert (state == StRun || state == StFlush ||
          !(u_obs.take_s1 || u_obs.take_s2 || u_obs.take_s3));
      push_in_capture :
      assert (!(ref_push_valid || fb_push_valid) || state == StRun || state == StFlush);
      ref_push_slot :
      assert (!ref_push_valid || (!ref_push.addr[RegionW] && in_slot(ref_push.addr, slot, len)));
      fb_push_slot :
      assert (!fb_push_valid || (fb_push.addr[RegionW] && in_slot(fb_push.addr, slot, len)));
      ref_fifo_count :
      assert (u_cap.u_ref_fifo.count_q <= 3'(FifoDepth) && u_cap.u_ref_fifo.write_ptr_q ==
          u_cap.u_ref_fifo.read_ptr_q + u_cap.u_ref_fifo.count_q[1:0]);
      fb_fifo_count :
      assert (u_cap.u_fb_fifo.count_q <= 3'(FifoDepth) && u_cap.u_fb_fifo.write_ptr_q ==
          u_cap.u_fb_fifo.read_ptr_q + u_cap.u_fb_fifo.count_q[1:0]);
      fifos_empty_between :
      assert (capturing || (ref_level == '0 && fb_level == '0 && !write_valid));
      ref_entries : assert (&ref_entry_ok);
      fb_entries : assert (&fb_entry_ok);
      write_slot : assert (!write_valid || in_slot(write_addr, slot, len));
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      alloc_only_free :
      assert (!(alloc_valid && alloc_ok) || (exists[alloc_slot] && !capture_owner[alloc_slot] &&
          !holder_owner[alloc_slot] && !export_owner[alloc_slot]));
      alloc_when_any_free :
      assert (alloc_ok == ((exists & ~(capture_owner | holder_owner | export_owner)) != '0));
      free_exactly_released :
      assert (slot_free == (exists & ~(capture_owner | holder_owner | export_owner)));
      acquire_rule : assert (exp_acquire_ok == acquire_allowed);
      one_capture : assert ((capture_owner & (capture_owner - 1'b1)) == '0);
      end_by_capture : assert (!cap_end_valid || capture_owner[cap_end_slot]);
      length_held : assert (&length_kept);
      write_cover : cover (write_valid);
      discard_cover : cover (cap_end_valid && !cap_end_keep);
      write_in_capture : assert (!write_valid || (capture_owner & write_hits) != '0);
      write_not_owned :
      assert (!write_valid || ((holder_owner | export_owner) & write_hits) == '0);
    end
  end

endmodule
