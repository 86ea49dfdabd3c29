// =============================================================================
// dzg_polar_scoreboard.sv : polar output beats against expected.txt
// =============================================================================

module dzg_polar_scoreboard (
  input logic        aclk,
  input logic        aresetn,
  input logic        m_axis_tvalid,
  input logic        m_axis_tready,
  input logic [63:0] m_axis_tdata,
  input logic        m_axis_tlast,
  input logic        m_axis_tuser
);

  import dzg_polar_tb_pkg::*;

  // ===========================================================================
  // Expected jobs
  // ===========================================================================

  typedef struct packed {
    logic        last;
    logic        user;
    logic [63:0] data;
  } beat_t;

  typedef enum int {
    FATE_PENDING,
    FATE_OUTPUT,
    FATE_ABORTED,
    FATE_DROPPED,
    FATE_LOST
  } fate_e;

  localparam int MISMATCH_PRINTS = 8;

  beat_t       beats[$];
  int unsigned job_start[$];
  fate_e       job_fate[$];
  job_t        jobs[$];
  bit          job_received[$];
  int unsigned job_count;
  int unsigned expected_total;

  // position in the expected stream
  int unsigned current_job;
  int unsigned beat_in_job;
  int          abort_at;
  int unsigned first_drop;

  int unsigned received;
  int unsigned mismatches;
  int unsigned job_index;
  longint      cycle;

  // register tallies since the last hard reset or counter clear
  int unsigned status_beats;
  int unsigned rejected_jobs;
  int unsigned aborted_jobs;
  int unsigned aborted_beats;
  int unsigned crc_fail_jobs;
  logic [31:0] err_bits;

  // jobs by fate, whole run
  int unsigned total_output;
  int unsigned total_aborted;
  int unsigned total_dropped;
  int unsigned total_lost;

  longint      status_cycles[$];
  longint      job_status_cycle[int unsigned];

  initial begin
    abort_at = -1;
    err_bits = '0;
    cycle    = 0;
  end

  function automatic void push(input logic [63:0] data, input logic user, input logic last);
    if ((beats.size() == 0) || beats[$].last) begin
      job_start.push_back(beats.size());
      job_fate.push_back(FATE_PENDING);
      job_received.push_back(1'b0);
      job_count++;
    end
    beats.push_back('{last: last, user: user, data: data});
    expected_total++;
  endfunction

  function automatic void push_job(input job_t job);
    jobs.push_back(job);
  endfunction

  function automatic void input_done(input int unsigned job);
    if (job < job_count) job_received[job] = 1'b1;
  endfunction

  function automatic bit done();
    return (current_job >= job_count);
  endfunction

  function automatic int unsigned job_end(input int unsigned job);
    return (job + 1 < job_count) ? job_start[job+1] : beats.size();
  endfunction

  function automatic status_t status_of(input int unsigned job);
    return status_t'(beats[job_end(job)-1].data);
  endfunction

  // ===========================================================================
  // Vector consistency
  // ===========================================================================

  // The status beat of every job must agree with its line of jobs.txt, and
  // only status beats may carry tuser or tlast.
  function automatic string check_vectors();
    status_t word;
    if (jobs.size() != job_count) begin
      return $sformatf("jobs.txt holds %0d jobs but expected.txt %0d", jobs.size(), job_count);
    end
    foreach (beats[i]) begin
      if (beats[i].user !== beats[i].last) return $sformatf("expected.txt beat %0d: tuser differs from tlast", i);
    end
    for (int unsigned job = 0; job < job_count; job++) begin
      word = status_of(job);
      if ((word.tag != 16'(jobs[job].tag)) || (word.crc_pass != jobs[job].crc_pass) ||
          (word.err != 4'(jobs[job].err)) || (word.rank != 3'(jobs[job].rank)) ||
          (word.metric != 24'(jobs[job].metric)) || word.aborted ||
          ((jobs[job].err == ERR_NONE) && (word.list != 4'(jobs[job].list)))) begin
        return $sformatf("job %0d: status beat %016h disagrees with jobs.txt", job, word);
      end
    end
    return "";
  endfunction

  // ===========================================================================
  // Expected beat
  // ===========================================================================

  // Closes a packet cut short by a soft reset: tag of the job, aborted,
  // error ABORTED, everything else zero.
  function automatic beat_t aborted_beat(input int unsigned job);
    status_t word;
    status_t decoded;
    decoded      = status_of(job);
    word         = '0;
    word.tag     = decoded.tag;
    word.aborted = 1'b1;
    word.err     = 4'(ERR_ABORTED);
    return '{last: 1'b1, user: 1'b1, data: 64'(word)};
  endfunction

  function automatic int unsigned beats_left();
    if (current_job >= job_count) return 0;
    return job_end(current_job) - job_start[current_job] - beat_in_job;
  endfunction

  function automatic beat_t next_beat();
    if ((abort_at >= 0) && (beat_in_job == abort_at)) return aborted_beat(current_job);
    return beats[job_start[current_job] + beat_in_job];
  endfunction

  // Kind of the next expected beat, in the terms of the held-beat phases
  function automatic int next_kind();
    beat_t want;
    if (current_job >= job_count) return -1;
    if ((abort_at >= 0) && (beat_in_job == abort_at)) return -1;
    want = next_beat();
    if (want.last && (jobs[current_job].err != ERR_NONE)) return HELD_STATUS_ONLY;
    if (!want.last && (beat_in_job == 0)) return HELD_FIRST_PAYLOAD;
    if (want.last && (beat_in_job != 0)) return HELD_LAST_STATUS;
    return -1;
  endfunction

  function automatic bit pending(input int unsigned job);
    return (job < job_count) && (job_fate[job] == FATE_PENDING);
  endfunction

  function automatic void skip_resolved();
    while ((current_job < job_count) && (job_fate[current_job] != FATE_PENDING)) current_job++;
  endfunction

  // The job at the head of the output has all its input and no beat on the
  // output yet, so it is being decoded.
  function automatic bit decoding(input bit output_valid);
    if (current_job >= job_count) return 1'b0;
    return (job_fate[current_job] == FATE_PENDING) && job_received[current_job] && (beat_in_job == 0) &&
           (jobs[current_job].err == ERR_NONE) && !output_valid;
  endfunction

  // ===========================================================================
  // Register tallies
  // ===========================================================================

  function automatic void tally(input job_t job, input bit aborted);
    status_beats++;
    if (aborted) begin
      aborted_jobs++;
      aborted_beats++;
      err_bits[ERR_ABORTED] = 1'b1;
      return;
    end
    if ((job.err >= 1) && (job.err <= ERR_LONG)) rejected_jobs++;
    if ((job.err == ERR_NONE) && !job.crc_pass) crc_fail_jobs++;
    if (job.err != ERR_NONE) err_bits[job.err] = 1'b1;
  endfunction

  function automatic void clear_counters();
    status_beats  = 0;
    rejected_jobs = 0;
    aborted_jobs  = 0;
    aborted_beats = 0;
    crc_fail_jobs = 0;
  endfunction

  function automatic void clear_err_bits(input logic [31:0] bits);
    err_bits &= ~bits;
  endfunction

  // ===========================================================================
  // Resets
  // ===========================================================================

  // Every job accepted and not yet output is lost, and the counters restart.
  function automatic void hard_reset(input int unsigned accepted);
    for (int unsigned job = current_job; (job < accepted) && (job < job_count); job++) begin
      if (job_fate[job] == FATE_PENDING) begin
        job_fate[job] = FATE_LOST;
        total_lost++;
      end
    end
    beat_in_job = 0;
    abort_at    = -1;
    clear_counters();
    err_bits = '0;
    skip_resolved();
  endfunction

  // Called once the soft reset is in force with the output frozen. A packet
  // under way keeps the beat on the bus and is then closed by the aborted
  // status beat. A first beat already valid counts as an output under way.
  function automatic void soft_reset_begin(input bit held_valid);
    bit started;
    started    = (beat_in_job != 0) || held_valid;
    first_drop = current_job + (started ? 1 : 0);
    if (started && (current_job < job_count)) begin
      if (!(held_valid && next_beat().last)) abort_at = beat_in_job + (held_valid ? 1 : 0);
    end
  endfunction

  // A soft reset written while the output flows: the open packet may go on
  // until the reset takes effect, and is then closed by its aborted status
  // beat. Every later job is dropped.
  bit abort_open;

  function automatic void soft_reset_flowing();
    first_drop = current_job + 1;
    abort_open = 1'b1;
  endfunction

  // A soft reset written under full traffic. Until it takes effect, jobs
  // may still finish and the next ones start, so until the release the
  // expected stream goes on across jobs and an open packet may be closed by
  // its aborted status beat. The testbench checks on its own that no beat
  // but the held one and that close follows the reset. A job with no beat
  // sent by the release is dropped.
  bit window_open;

  function automatic void soft_reset_window();
    first_drop  = current_job;
    window_open = 1'b1;
  endfunction

  // Called at the end of the soft reset with the headers accepted so far:
  // every job from first_drop on is dropped without output.
  function automatic void soft_reset_end(input int unsigned accepted);
    window_open = 1'b0;
    for (int unsigned job = first_drop; (job < accepted) && (job < job_count); job++) begin
      if (job_fate[job] == FATE_PENDING) begin
        job_fate[job] = FATE_DROPPED;
        aborted_jobs++;
        total_dropped++;
      end
    end
    if (beat_in_job == 0) skip_resolved();
  endfunction

  // ===========================================================================
  // Comparison
  // ===========================================================================

  function automatic string describe(input status_t word);
    return $sformatf("tag %04h crc_pass %0b aborted %0b err %0d rank %0d list %0d metric %0d", word.tag,
                     word.crc_pass, word.aborted, word.err, word.rank, word.list, word.metric);
  endfunction

  function automatic void compare(input logic [63:0] data, input logic user, input logic last);
    beat_t want;
    if (current_job >= job_count) begin
      dzg_tb_pkg::report_error($sformatf("scoreboard: unexpected output beat %0d at cycle %0d, got %016h user %0b last %0b",
                                         received, cycle, data, user, last));
      received++;
      return;
    end
    want = next_beat();
    if (abort_open) begin
      if ({last, user, data} === {1'b1, 1'b1, aborted_beat(current_job).data}) begin
        want     = aborted_beat(current_job);
        abort_at = beat_in_job;
      end
      if (last) abort_open = 1'b0;
    end
    if (window_open && (beat_in_job != 0) &&
        ({last, user, data} === {1'b1, 1'b1, aborted_beat(current_job).data})) begin
      want     = aborted_beat(current_job);
      abort_at = beat_in_job;
    end
    if ((data !== want.data) || (user !== want.user) || (last !== want.last)) begin
      mismatches++;
      if (mismatches <= MISMATCH_PRINTS) begin
        dzg_tb_pkg::report_error($sformatf(
            "scoreboard: job %0d beat %0d cycle %0d expected %016h user %0b last %0b, got %016h user %0b last %0b",
            current_job, beat_in_job, cycle, want.data, want.user, want.last, data, user, last));
        if (want.last && last) $display("%0t SCOREBOARD job %0d status expected %s, got %s", $time, current_job,
                                        describe(status_t'(want.data)), describe(status_t'(data)));
      end
    end
    received++;
    if (!want.last) begin
      beat_in_job++;
      return;
    end

    // status beat closes the job
    tally(jobs[current_job], abort_at >= 0);
    if (abort_at >= 0) begin
      job_fate[current_job] = FATE_ABORTED;
      total_aborted++;
    end else begin
      job_fate[current_job] = FATE_OUTPUT;
      total_output++;
    end
    status_cycles.push_back(cycle);
    job_status_cycle[current_job] = cycle;
    job_index++;
    beat_in_job = 0;
    abort_at    = -1;
    skip_resolved();
  endfunction

  always @(posedge aclk) begin
    cycle <= cycle + 1;
    if (aresetn && m_axis_tvalid && m_axis_tready) compare(m_axis_tdata, m_axis_tuser, m_axis_tlast);
  end

  // ===========================================================================
  // Status beat intervals
  // ===========================================================================

  // Intervals over stride status beats, so a stride of two measures pairs,
  // after the first warmup status beats. Only whole strides are counted.
  function automatic int unsigned interval_count(input int unsigned warmup, input int unsigned stride);
    return (status_cycles.size() > warmup + stride) ? (status_cycles.size() - warmup - 1) / stride : 0;
  endfunction

  function automatic real interval_mean(input int unsigned warmup, input int unsigned stride);
    int unsigned count;
    count = interval_count(warmup, stride);
    if (count == 0) return 0.0;
    return real'(status_cycles[warmup + count * stride] - status_cycles[warmup]) / real'(count);
  endfunction

  function automatic longint interval_max(input int unsigned warmup, input int unsigned stride);
    longint worst;
    worst = 0;
    for (int unsigned i = warmup + stride; i < status_cycles.size(); i += stride) begin
      if (status_cycles[i] - status_cycles[i-stride] > worst) worst = status_cycles[i] - status_cycles[i-stride];
    end
    return worst;
  endfunction

endmodule
