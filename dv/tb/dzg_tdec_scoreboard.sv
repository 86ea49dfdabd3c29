// =============================================================================
// dzg_tdec_scoreboard.sv : output beats against expected out.hex
// =============================================================================

module dzg_tdec_scoreboard (
  input logic        aclk,
  input logic        aresetn,
  input logic        m_axis_tvalid,
  input logic        m_axis_tready,
  input logic [63:0] m_axis_tdata,
  input logic        m_axis_tlast,
  input logic        m_axis_tuser
);

  import dzg_pkg::*;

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

  // two-state counters start at zero before the vector files are loaded
  beat_t       beats[$];
  int unsigned job_start[$];
  fate_e       job_fate[$];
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

  // tallies of the status beats that came out since the last hard reset
  int unsigned status_beats;
  int unsigned rejected_jobs;
  int unsigned aborted_jobs;
  int unsigned dropped_jobs;
  int unsigned aborted_beats;
  int unsigned crc_fail_jobs;
  logic [31:0] err_bits;

  // jobs by fate, whole run
  int unsigned total_output;
  int unsigned total_aborted;
  int unsigned total_dropped;
  int unsigned total_lost;

  // status beat timing
  longint      cycle;
  longint      status_cycles[$];

  initial begin
    abort_at = -1;
    err_bits = '0;
  end

  function automatic void push(input logic last, input logic user, input logic [63:0] data);
    if ((beats.size() == 0) || beats[$].last) begin
      job_start.push_back(beats.size());
      job_fate.push_back(FATE_PENDING);
      job_count++;
    end
    beats.push_back('{last: last, user: user, data: data});
    expected_total++;
  endfunction

  function automatic bit done();
    return (current_job >= job_count);
  endfunction

  // ===========================================================================
  // Expected beat
  // ===========================================================================

  // The status beat that closes a packet cut short by a soft reset: tag and K
  // of the job, halves 0, no CRC verdict, aborted, error ABORTED.
  function automatic beat_t aborted_beat(input int unsigned job);
    status_t word;
    word           = '0;
    word.tag       = beats[job_end(job)-1].data[15:0];
    word.k         = beats[job_end(job)-1].data[47:32];
    word.aborted   = 1'b1;
    word.err       = ERR_ABORTED;
    return '{last: 1'b1, user: 1'b1, data: 64'(word)};
  endfunction

  function automatic int unsigned job_end(input int unsigned job);
    return (job + 1 < job_count) ? job_start[job+1] : beats.size();
  endfunction

  // beats of the current job still to come, as out.hex has them
  function automatic int unsigned beats_left();
    if (current_job >= job_count) return 0;
    return job_end(current_job) - job_start[current_job] - beat_in_job;
  endfunction

  function automatic beat_t next_beat();
    if ((abort_at >= 0) && (beat_in_job == abort_at)) return aborted_beat(current_job);
    return beats[job_start[current_job] + beat_in_job];
  endfunction

  function automatic void skip_resolved();
    while ((current_job < job_count) && (job_fate[current_job] != FATE_PENDING)) current_job++;
  endfunction

  // status bits 27:21, err down to crc_checked
  function automatic void tally(input logic [6:0] flags);
    logic [ERR_W-1:0] err;
    logic             aborted;
    logic             crc_pass;
    logic             crc_checked;
    {err, aborted, crc_pass, crc_checked} = flags;
    status_beats++;
    if ((err >= ERR_K) && (err <= ERR_LONG)) rejected_jobs++;
    if (aborted) begin
      aborted_jobs++;
      aborted_beats++;
    end
    if (crc_checked && !crc_pass) crc_fail_jobs++;
    if (err != ERR_NONE) err_bits[{1'b0, err}] = 1'b1;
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
    beat_in_job   = 0;
    abort_at      = -1;
    status_beats  = 0;
    rejected_jobs = 0;
    aborted_jobs  = 0;
    dropped_jobs  = 0;
    aborted_beats = 0;
    crc_fail_jobs = 0;
    err_bits      = '0;
    skip_resolved();
  endfunction

  // Called once the soft reset is in force and the output is frozen. A packet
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

  // Called at the end of the soft reset with the headers accepted so far:
  // every job from first_drop on is dropped without output.
  function automatic void soft_reset_end(input int unsigned accepted);
    for (int unsigned job = first_drop; (job < accepted) && (job < job_count); job++) begin
      if (job_fate[job] == FATE_PENDING) begin
        job_fate[job] = FATE_DROPPED;
        aborted_jobs++;
        dropped_jobs++;
        total_dropped++;
      end
    end
    if (beat_in_job == 0) skip_resolved();
  endfunction

  // ===========================================================================
  // Comparison
  // ===========================================================================

  function automatic void compare(input logic [63:0] data, input logic last, input logic user);
    beat_t want;
    if (current_job >= job_count) begin
      dzg_tb_pkg::report_error($sformatf("scoreboard: unexpected output beat %0d data %016h last %0b user %0b",
                                         received, data, last, user));
      received++;
      return;
    end
    want = next_beat();
    if ((data !== want.data) || (last !== want.last) || (user !== want.user)) begin
      mismatches++;
      if (mismatches <= MISMATCH_PRINTS) begin
        dzg_tb_pkg::report_error($sformatf(
            "scoreboard: job %0d beat %0d (stream beat %0d) got %016h last %0b user %0b, expected %016h last %0b user %0b",
            current_job, beat_in_job, received, data, last, user, want.data, want.last, want.user));
      end
    end
    received++;
    if (!want.last) begin
      beat_in_job++;
      return;
    end

    // status beat closes the job
    tally(want.data[27:21]);
    if (abort_at >= 0) begin
      job_fate[current_job] = FATE_ABORTED;
      total_aborted++;
    end else begin
      job_fate[current_job] = FATE_OUTPUT;
      total_output++;
    end
    status_cycles.push_back(cycle);
    job_index++;
    beat_in_job = 0;
    abort_at    = -1;
    skip_resolved();
  endfunction

  always @(posedge aclk) begin
    cycle <= cycle + 1;
    if (aresetn && m_axis_tvalid && m_axis_tready) compare(m_axis_tdata, m_axis_tlast, m_axis_tuser);
  end

  // ===========================================================================
  // Status beat interval
  // ===========================================================================

  // Mean interval between status beats after the first warmup ones; zero when
  // there are too few to measure.
  function automatic real status_interval(input int unsigned warmup);
    int unsigned count;
    count = status_cycles.size();
    if ((count < warmup + 2)) return 0.0;
    return real'(status_cycles[count-1] - status_cycles[warmup]) / real'(count - 1 - warmup);
  endfunction

  function automatic longint status_interval_max(input int unsigned warmup);
    longint worst;
    worst = 0;
    for (int unsigned i = warmup + 1; i < status_cycles.size(); i++) begin
      if (status_cycles[i] - status_cycles[i-1] > worst) worst = status_cycles[i] - status_cycles[i-1];
    end
    return worst;
  endfunction

endmodule
