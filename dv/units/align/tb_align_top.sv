// Testbench top of mtp_align with a capture memory model and a stream sink
module tb_align_top
  import mtp_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [                     LagW-1:0] lag_range,
    input  logic [                    ConfW-1:0] conf_threshold,
    input  logic                                 job_valid,
    output logic                                 job_ready,
    input  logic [                ChainIdxW-1:0] job_chain,
    input  logic [                 CapSlotW-1:0] job_slot,
    input  logic [                  CapLenW-1:0] job_cap_len,
    input  logic                                 abort,
    output logic                                 result_valid,
    output logic [$bits(mtp_align_result_t)-1:0] result_bits,
    input  logic                                 stream_start,
    input  logic                                 stream_done,
    output logic                                 busy,
    input  logic [                          6:0] grant_gap,
    input  logic [                          6:0] ready_gap,
    input  logic                                 grant_hold,
    output logic [                         31:0] cycle,
    output logic [                         15:0] beat_count,
    output logic [                         15:0] jobs_accepted,
    output logic [                         15:0] results_seen,
    output logic [                         15:0] reads_granted,
    output logic [                         15:0] reads_outside_slot,
    output logic [                         15:0] request_changes,
    output logic [                         15:0] stream_changes,
    output logic [                          7:0] reads_in_flight
);

  localparam int unsigned StreamW = $bits(mtp_align_stream_t);
  localparam int unsigned MaxBeats = 8192;

  // Memory content and the recorded stream, written and read by the testbench
  logic [CapWordW-1:0] mem[CapWords];
  logic [StreamW-1:0] beats[MaxBeats];

  mtp_job_t job;
  mtp_align_result_t result;
  logic req_valid;
  logic req_ready;
  mtp_cap_req_t req;
  logic rsp_valid;
  mtp_cap_rsp_t rsp;
  logic stream_valid;
  logic stream_ready;
  mtp_align_stream_t stream;

  assign job.chain = job_chain;
  assign job.slot = job_slot;
  assign job.cap_len = job_cap_len;
  assign job.software = 1'b0;
  assign job.cap_fail = 1'b0;
  assign result_bits = result;

  mtp_align u_align (
      .clk           (clk),
      .rst_n         (rst_n),
      .lag_range     (lag_range),
      .conf_threshold(conf_threshold),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .abort         (abort),
      .result_valid  (result_valid),
      .result        (result),
      .stream_start  (stream_start),
      .stream_valid  (stream_valid),
      .stream_ready  (stream_ready),
      .stream        (stream),
      .stream_done   (stream_done),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req           (req),
      .rsp_valid     (rsp_valid),
      .rsp           (rsp),
      .busy          (busy)
  );

  // Grants with random gaps, never to a write, and none at all while grant_hold is high
  logic grant_block;
  always_ff @(posedge clk) grant_block <= ($urandom_range(99) < grant_gap);
  assign req_ready = req_valid && !grant_block && !grant_hold;

  // Response in the third cycle after the grant
  logic [CapReadLatency-1:0] pipe_valid;
  logic [CapAddrW-1:0] pipe_addr[CapReadLatency];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[CapReadLatency-2:0], req_valid && req_ready};
    end
  end
  always_ff @(posedge clk) begin
    pipe_addr[0] <= req.addr;
    for (int k = 1; k < CapReadLatency; k++) pipe_addr[k] <= pipe_addr[k-1];
  end
  assign rsp_valid = pipe_valid[CapReadLatency-1];
  assign rsp.rdata = mem[pipe_addr[CapReadLatency-1]];

  always_comb begin
    reads_in_flight = '0;
    for (int k = 0; k < CapReadLatency; k++) reads_in_flight += 8'(pipe_valid[k]);
  end

  // Stream sink with random backpressure
  logic ready_block;
  always_ff @(posedge clk) ready_block <= ($urandom_range(99) < ready_gap);
  assign stream_ready = !ready_block;

  // Slot of the job in flight
  mtp_job_t held_job;
  logic [CapAddrW-1:0] slot_words;
  logic [CapAddrW-1:0] slot_base;
  assign slot_words = CapAddrW'(256) << (held_job.cap_len > 2 ? 2 : held_job.cap_len);
  assign slot_base  = CapAddrW'(held_job.slot) * slot_words;

  logic [CapAddrW-1:0] region_addr;
  logic in_slot;
  assign region_addr = {1'b0, req.addr[CapAddrW-2:0]};
  assign in_slot = !req.write && region_addr >= slot_base && region_addr < slot_base + slot_words;

  // Probes of the fine score comparison, read only to show that a test reached its corner
  logic probe_comparing;
  logic probe_best_valid;
  logic probe_best_energy_zero;
  assign probe_comparing = |u_align.u_score.comparing_q;
  assign probe_best_valid = |u_align.u_score.best_valid_q;
  assign probe_best_energy_zero = u_align.u_score.best_energy_q == '0;

  logic [31:0] comparing_cycles;
  logic [31:0] zero_best_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comparing_cycles <= '0;
      zero_best_cycles <= '0;
    end else if (probe_comparing) begin
      comparing_cycles <= comparing_cycles + 1;
      if (probe_best_valid && probe_best_energy_zero) zero_best_cycles <= zero_best_cycles + 1;
    end
  end

  // Checks and counters
  logic held_valid;
  mtp_cap_req_t held_req;
  logic held_stream_valid;
  mtp_align_stream_t held_stream;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
      beat_count <= '0;
      jobs_accepted <= '0;
      results_seen <= '0;
      reads_granted <= '0;
      reads_outside_slot <= '0;
      request_changes <= '0;
      stream_changes <= '0;
      held_valid <= 1'b0;
      held_stream_valid <= 1'b0;
      held_job <= '0;
    end else begin
      cycle <= cycle + 1;
      if (job_valid && job_ready) begin
        jobs_accepted <= jobs_accepted + 1;
        held_job <= job;
      end
      if (result_valid) results_seen <= results_seen + 1;
      if (req_valid && req_ready) begin
        reads_granted <= reads_granted + 1;
        if (!in_slot) reads_outside_slot <= reads_outside_slot + 1;
      end
      if (held_valid && (!req_valid || req != held_req)) request_changes <= request_changes + 1;
      held_valid <= req_valid && !req_ready;
      held_req   <= req;
      if (held_stream_valid && (!stream_valid || stream != held_stream)) begin
        stream_changes <= stream_changes + 1;
      end
      held_stream_valid <= stream_valid && !stream_ready;
      held_stream <= stream;
      if (stream_valid && stream_ready) begin
        if (beat_count < 16'(MaxBeats)) beats[beat_count[12:0]] <= stream;
        beat_count <= beat_count + 1;
      end
      if (stream_start) beat_count <= '0;
    end
  end

endmodule
