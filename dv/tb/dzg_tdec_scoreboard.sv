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
  // Expected beats and tallies
  // ===========================================================================

  typedef struct packed {
    logic        last;
    logic        user;
    logic [63:0] data;
  } beat_t;

  localparam int MISMATCH_PRINTS = 8;

  beat_t       expected[$];
  int unsigned expected_total = 0;
  int unsigned received;
  int unsigned mismatches;
  int unsigned job_index;
  int unsigned beat_in_job;

  // expected status tallies, used for register checks
  int unsigned status_beats   = 0;
  int unsigned rejected_jobs  = 0;
  int unsigned aborted_jobs   = 0;
  int unsigned crc_fail_jobs  = 0;
  logic [31:0] err_bits       = '0;

  // status beat timing
  longint      cycle;
  longint      status_cycles[$];

  initial begin
    received    = 0;
    mismatches  = 0;
    job_index   = 0;
    beat_in_job = 0;
    cycle       = 0;
  end

  function automatic void push(input logic last, input logic user, input logic [63:0] data);
    logic [ERR_W-1:0] err;
    logic             crc_checked;
    logic             crc_pass;
    logic             aborted;
    expected.push_back('{last: last, user: user, data: data});
    expected_total++;
    if (user) begin
      {err, aborted, crc_pass, crc_checked} = data[27:21];
      status_beats++;
      if ((err >= ERR_K) && (err <= ERR_LONG)) rejected_jobs++;
      if (aborted) aborted_jobs++;
      if (crc_checked && !crc_pass) crc_fail_jobs++;
      if (err != ERR_NONE) err_bits[{1'b0, err}] = 1'b1;
    end
  endfunction

  function automatic bit done();
    return (received >= expected_total);
  endfunction

  // ===========================================================================
  // Comparison
  // ===========================================================================

  always @(posedge aclk) begin
    cycle <= cycle + 1;
    if (aresetn && m_axis_tvalid && m_axis_tready) begin
      if (expected.size() == 0) begin
        dzg_tb_pkg::report_error($sformatf("scoreboard: unexpected output beat %0d data %016h last %0b user %0b",
                                           received, m_axis_tdata, m_axis_tlast, m_axis_tuser));
      end else begin
        beat_t want;
        want = expected.pop_front();
        if ((m_axis_tdata !== want.data) || (m_axis_tlast !== want.last) || (m_axis_tuser !== want.user)) begin
          mismatches <= mismatches + 1;
          if (mismatches < MISMATCH_PRINTS) begin
            dzg_tb_pkg::report_error($sformatf(
                "scoreboard: job %0d beat %0d (stream beat %0d) got %016h last %0b user %0b, expected %016h last %0b user %0b",
                job_index, beat_in_job, received, m_axis_tdata, m_axis_tlast, m_axis_tuser,
                want.data, want.last, want.user));
          end
        end
      end
      received    <= received + 1;
      beat_in_job <= m_axis_tlast ? 0 : beat_in_job + 1;
      if (m_axis_tlast) begin
        status_cycles.push_back(cycle);
        job_index <= job_index + 1;
      end
    end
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
