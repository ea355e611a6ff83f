// Capture memory and arbiter with free writers, readers, slot commands and configuration.
// The memory writes are observed at the ports of the eight RAM macros, which are black boxes.
module mtp_fv_cap_arb
  import mtp_pkg::*;
#(
    localparam int unsigned Writers = 2,
    localparam int unsigned DataW = 8,
    localparam type word_req_t = struct packed {
      logic                write;
      logic [CapAddrW-1:0] addr;
      logic [DataW-1:0]    wdata;
    }
) (
    input logic                        clk,
    input mtp_arb_cfg_t                arb_cfg,
    input logic         [ CapLenW-1:0] cap_len,
    input logic                        ref_push_valid,
    input word_req_t                   ref_push,
    input logic                        fb_push_valid,
    input word_req_t                   fb_push,
    input logic                        adapt_req_valid,
    input word_req_t                   adapt_req,
    input logic                        exp_req_valid,
    input word_req_t                   exp_req,
    input logic                        alloc_valid,
    input logic                        cap_end_valid,
    input logic         [CapSlotW-1:0] cap_end_slot,
    input logic                        cap_end_keep,
    input logic                        hold_release_valid,
    input logic         [CapSlotW-1:0] hold_release_slot,
    input logic                        exp_acquire_valid,
    input logic         [CapSlotW-1:0] exp_acquire_slot,
    input logic                        exp_release_valid,
    input logic         [CapSlotW-1:0] exp_release_slot,
    input logic         [ Writers-1:0] pick
);

  localparam int unsigned Macros = 8;
  localparam int unsigned RegionBit = CapAddrW - 1;
  localparam int unsigned LevelW = 3;
  localparam logic [LevelW-1:0] UrgentLevel = 3'd3;
  localparam logic [LevelW-1:0] FullLevel = 3'd4;
  localparam int unsigned PendingW = 3;
  localparam logic [PendingW-1:0] PendingMax = 3'd4;
  localparam int unsigned GapW = 2;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned PtrW = 2;

  logic                        rst_n = 1'b0;

  logic                        adapt_req_ready;
  logic                        adapt_rsp_valid;
  mtp_cap_rsp_t                adapt_rsp;
  logic                        exp_req_ready;
  logic                        exp_rsp_valid;
  mtp_cap_rsp_t                exp_rsp;
  logic         [  LevelW-1:0] ref_level;
  logic         [  LevelW-1:0] fb_level;
  logic                        alloc_ok;
  logic         [CapSlotW-1:0] alloc_slot;
  logic                        exp_acquire_ok;
  logic         [CapSlots-1:0] slot_free;
  logic         [ CapLenW-1:0] eff_len;

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  mtp_cap #(
      .req_t(word_req_t)
  ) u_cap (
      .clk               (clk),
      .rst_n             (rst_n),
      .arb_cfg           (arb_cfg),
      .cap_len           (cap_len),
      .ref_push_valid    (ref_push_valid),
      .ref_push          (ref_push),
      .fb_push_valid     (fb_push_valid),
      .fb_push           (fb_push),
      .ref_level         (ref_level),
      .fb_level          (fb_level),
      .adapt_req_valid   (adapt_req_valid),
      .adapt_req_ready   (adapt_req_ready),
      .adapt_req         (adapt_req),
      .adapt_rsp_valid   (adapt_rsp_valid),
      .adapt_rsp         (adapt_rsp),
      .exp_req_valid     (exp_req_valid),
      .exp_req_ready     (exp_req_ready),
      .exp_req           (exp_req),
      .exp_rsp_valid     (exp_rsp_valid),
      .exp_rsp           (exp_rsp),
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

  // Writer signals by index
  logic      [      Writers-1:0]             push;
  word_req_t [      Writers-1:0]             push_word;
  logic      [      Writers-1:0][LevelW-1:0] level;
  logic      [      Writers-1:0]             writer_grant;
  logic      [CapRequesters-1:0]             grant;

  assign push         = {fb_push_valid, ref_push_valid};
  assign push_word    = {fb_push, ref_push};
  assign level        = {fb_level, ref_level};
  assign grant        = u_cap.grant;
  assign writer_grant = {grant[ReqFb], grant[ReqRef]};

  // Writes at the macro ports
  logic [Macros-1:0] macro_write;
  logic [Macros-1:0] macro_enable;
  logic [Macros-1:0][CapAddrW-1:0] macro_addr;
  logic [Macros-1:0][DataW-1:0] macro_data;
  logic [CapAddrW-1:0] write_addr;
  logic [DataW-1:0] write_data;
  logic [Writers-1:0] writer_write;

  for (genvar m = 0; m < Macros; m++) begin : g_port
    assign macro_enable[m] = u_cap.g_macro[m].u_ram.en;
    assign macro_write[m]  = u_cap.g_macro[m].u_ram.en && u_cap.g_macro[m].u_ram.we;
    assign macro_addr[m]   = {3'(m), u_cap.g_macro[m].u_ram.addr};
    assign macro_data[m]   = u_cap.g_macro[m].u_ram.wdata[DataW-1:0];
  end

  always_comb begin
    write_addr = '0;
    write_data = '0;
    for (int unsigned m = 0; m < Macros; m++) begin
      if (macro_write[m]) begin
        write_addr = write_addr | macro_addr[m];
        write_data = write_data | macro_data[m];
      end
    end
  end

  // A write in cycle t belongs to the writer granted in cycle t - 1. The tracked word
  // checks its full address, so a word sent to the wrong region still fails.
  logic [Writers-1:0] granted_q = '0;

  always_ff @(posedge clk) begin
    granted_q <= rst_n ? writer_grant : '0;
  end

  assign writer_write = granted_q & {Writers{macro_write != '0}};

  // Interface rules of the environment
  logic [Writers-1:0][GapW-1:0] push_gap_q = '0;
  logic adapt_wait_q = 1'b0;
  logic exp_wait_q = 1'b0;
  word_req_t adapt_req_q;
  word_req_t exp_req_q;

  always_ff @(posedge clk) begin
    for (int unsigned w = 0; w < Writers; w++) begin
      if (push[w]) begin
        push_gap_q[w] <= 2'd3;
      end else if (push_gap_q[w] != '0) begin
        push_gap_q[w] <= push_gap_q[w] - 1'b1;
      end
    end
    adapt_wait_q <= rst_n && adapt_req_valid && !adapt_req_ready;
    exp_wait_q   <= rst_n && exp_req_valid && !exp_req_ready;
    adapt_req_q  <= adapt_req;
    exp_req_q    <= exp_req;
  end

  always_comb begin
    for (int unsigned w = 0; w < Writers; w++) begin
      assume (!push[w] || (rst_n && push_gap_q[w] == '0));
      assume (!push[w] || (push_word[w].write && push_word[w].addr[RegionBit] == 1'(w)));
    end
    assume (!adapt_req_valid || !adapt_req.write);
    assume (!exp_req_valid || !exp_req.write);
    assume (!adapt_wait_q || (adapt_req_valid && adapt_req == adapt_req_q));
    assume (!exp_wait_q || (exp_req_valid && exp_req == exp_req_q));
    assume (!cap_end_valid || u_cap.u_slots.capture_q[cap_end_slot]);
    assume (!exp_release_valid || u_cap.u_slots.export_q[exp_release_slot]);
  end

  // Words pushed and not yet written, and one tracked word per writer
  logic      [Writers-1:0][PendingW-1:0] pending_q = '0;
  logic      [Writers-1:0]               chosen_q = '0;
  logic      [Writers-1:0]               written_q = '0;
  logic      [Writers-1:0][PendingW-1:0] ahead_q;
  word_req_t [Writers-1:0]               tracked_q;
  logic      [Writers-1:0]               choose;
  logic      [Writers-1:0]               tracked_write;

  for (genvar w = 0; w < Writers; w++) begin : g_writer
    assign choose[w] = push[w] && pick[w] && !chosen_q[w];
    assign tracked_write[w] = writer_write[w] && chosen_q[w] && !written_q[w] && ahead_q[w] == '0;

    always_ff @(posedge clk) begin
      pending_q[w] <= pending_q[w] + PendingW'(push[w]) - PendingW'(writer_write[w]);
      if (choose[w]) begin
        chosen_q[w]  <= 1'b1;
        tracked_q[w] <= push_word[w];
        ahead_q[w]   <= pending_q[w] - PendingW'(writer_write[w]);
      end else if (chosen_q[w] && !written_q[w]) begin
        if (tracked_write[w]) begin
          written_q[w] <= 1'b1;
        end else if (writer_write[w]) begin
          ahead_q[w] <= ahead_q[w] - 1'b1;
        end
      end
    end
  end

  // Urgent writers left waiting
  logic [Writers-1:0] urgent_wait_q = '0;

  always_ff @(posedge clk) begin
    for (int unsigned w = 0; w < Writers; w++) begin
      urgent_wait_q[w] <= rst_n && level[w] >= UrgentLevel && !writer_grant[w];
    end
  end

  // FIFO state for the induction lemmas
  logic [Writers-1:0] waiting;
  logic [Writers-1:0] in_access;
  logic [Writers-1:0][PtrW-1:0] position;
  logic [Writers-1:0][PtrW-1:0] read_ptr;
  logic [Writers-1:0][PtrW-1:0] write_ptr;
  word_req_t [Writers-1:0][FifoDepth-1:0] entry;

  assign read_ptr[0]  = u_cap.u_ref_fifo.read_ptr_q;
  assign read_ptr[1]  = u_cap.u_fb_fifo.read_ptr_q;
  assign write_ptr[0] = u_cap.u_ref_fifo.write_ptr_q;
  assign write_ptr[1] = u_cap.u_fb_fifo.write_ptr_q;

  for (genvar e = 0; e < FifoDepth; e++) begin : g_entry
    assign entry[0][e] = u_cap.u_ref_fifo.entries[e];
    assign entry[1][e] = u_cap.u_fb_fifo.entries[e];
  end

  // Writer properties
  for (genvar w = 0; w < Writers; w++) begin : g_check
    assign waiting[w]   = chosen_q[w] && !written_q[w];
    assign in_access[w] = waiting[w] && granted_q[w] && ahead_q[w] == '0;
    assign position[w]  = read_ptr[w] + PtrW'(ahead_q[w] - PendingW'(granted_q[w]));

    always_ff @(posedge clk) begin
      if (rst_n) begin
        level_bound : assert (level[w] <= UrgentLevel);
        no_overflow : assert (!push[w] || level[w] < FullLevel);
        deadline : assert (!urgent_wait_q[w] || writer_grant[w]);
        write_pushed : assert (!writer_write[w] || pending_q[w] != '0);
        pending_bound : assert (pending_q[w] <= PendingMax);
        tracked_addr : assert (!tracked_write[w] || write_addr == tracked_q[w].addr);
        tracked_data : assert (!tracked_write[w] || write_data == tracked_q[w].wdata);
        lemma_pending : assert (pending_q[w] == level[w] + PendingW'(granted_q[w]));
        lemma_pointers : assert (write_ptr[w] == read_ptr[w] + level[w][PtrW-1:0]);
        lemma_ahead : assert (!waiting[w] || ahead_q[w] < pending_q[w]);
        lemma_in_access :
        assert (!in_access[w] || (u_cap.access_addr_q == tracked_q[w].addr
            && u_cap.access_wdata_q[DataW-1:0] == tracked_q[w].wdata));
        lemma_in_fifo :
        assert (!waiting[w] || in_access[w] || entry[w][position[w]] == tracked_q[w]);
      end
    end
  end

  // Shared properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      one_grant : assert ((grant & (grant - 1'b1)) == '0);
      one_macro : assert ((macro_enable & (macro_enable - 1'b1)) == '0);
      ref_requested : assert (!grant[ReqRef] || ref_level != '0);
      fb_requested : assert (!grant[ReqFb] || fb_level != '0);
      adapt_requested : assert (!grant[ReqAdapt] || adapt_req_valid);
      exp_requested : assert (!grant[ReqExport] || exp_req_valid);
      adapt_in_budget : assert (!grant[ReqAdapt] || !u_cap.u_arb.blocked[ReqAdapt]);
      exp_in_budget : assert (!grant[ReqExport] || !u_cap.u_arb.blocked[ReqExport]);
      write_granted : assert ((macro_write != '0) == (granted_q != '0));
      lemma_access_write :
      assert ((granted_q != '0) == (u_cap.access_valid_q && u_cap.access_write_q));
      one_response : assert (!(adapt_rsp_valid && exp_rsp_valid));
    end
  end

endmodule
