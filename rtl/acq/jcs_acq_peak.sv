// =============================================================================
// jcs_acq_peak.sv : peak trackers, threshold, consistency and averaging
// =============================================================================
module jcs_acq_peak
  import jcs_pkg::*;
#(
    parameter int TIME_W = 24
) (
    input logic     clk,
    input logic     rst_n,
    input logic     flush,
    input acq_cfg_t acq_cfg,

    // NCO correction in force, added back to every peak's angle and taken off
    // the averaged one, so the result is the offset left under the correction
    // of the moment whatever it was during the streak
    input logic signed [NCO_W-1:0] nco_corr,

    // Metric of pairs 0 to 11 on consecutive cycles
    input logic                       met_valid,
    input logic        [         3:0] met_pair,
    input logic        [  TIME_W-1:0] met_time,
    input logic        [METRIC_W-1:0] met_rho,
    input logic signed [   ANG_W-1:0] met_angle,
    input logic                       met_branch,

    // A pair qualifies: consistent peaks and no better pair
    output logic                       ev_valid,
    output logic        [         3:0] ev_pair,
    output logic        [  TIME_W-1:0] ev_start,   // first sample of the next window
    output logic signed [   ANG_W-1:0] ev_angle,   // averaged correlation angle
    output logic        [METRIC_W-1:0] ev_metric,
    output logic                       ev_branch,  // stronger branch at the peak

    // Pulse extent around every valid emitted peak
    output logic             pk_valid,
    output logic [      3:0] pk_pair,
    output logic [BIN_W-1:0] pk_lead,
    output logic [BIN_W-1:0] pk_trail
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int NUM_PAIRS = 12;
  localparam int COUNT_W = 4;
  localparam int SUM_P_W = 17;
  localparam int SUM_A_W = ANG_W + 3;
  localparam int MAX_AVG = 3;
  localparam int MAX_PLACE = 8;
  localparam int RECIP_W = 17;
  localparam int PRODUCT_W = SUM_P_W + RECIP_W + 1;

  // round(2^16 / k), the placement average of k peak positions
  function automatic logic [RECIP_W-1:0] place_recip(logic [COUNT_W-1:0] count);
    case (count)
      4'd1:    return RECIP_W'(65536);
      4'd2:    return RECIP_W'(32768);
      4'd3:    return RECIP_W'(21845);
      4'd4:    return RECIP_W'(16384);
      4'd5:    return RECIP_W'(13107);
      4'd6:    return RECIP_W'(10923);
      4'd7:    return RECIP_W'(9362);
      default: return RECIP_W'(8192);
    endcase
  endfunction

  typedef logic [TIME_W-1:0] time_t;

  function automatic time_t pair_period(logic [3:0] pair);
    return time_t'(fft_size(mode_e'(pair[3:2]))) +
        time_t'(guard_len(mode_e'(pair[3:2]), guard_e'(pair[1:0])));
  endfunction

  function automatic time_t pair_guard(logic [3:0] pair);
    return time_t'(guard_len(mode_e'(pair[3:2]), guard_e'(pair[1:0])));
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  logic [        1:0] avg_log2;
  logic [COUNT_W-1:0] avg_count;
  logic [COUNT_W-1:0] need;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      avg_log2  <= '0;
      avg_count <= COUNT_W'(1);
      need      <= COUNT_W'(2);
    end else begin
      avg_log2  <= (acq_cfg.average > 4'(MAX_AVG)) ? 2'(MAX_AVG) : acq_cfg.average[1:0];
      avg_count <= COUNT_W'(1) << avg_log2;
      if (acq_cfg.confirm >= avg_count && acq_cfg.confirm >= COUNT_W'(2)) begin
        need <= acq_cfg.confirm;
      end else if (avg_count >= COUNT_W'(2)) begin
        need <= avg_count;
      end else begin
        need <= COUNT_W'(2);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pair state rings
  // ---------------------------------------------------------------------------
  // Every sample visits the twelve pairs in order on consecutive cycles, so
  // the state of each pair lives in a ring that turns one place per visit.
  // The pair under update is always at the head and its new state enters at
  // the tail, and between samples the ring rests with pair p at entry p.
  typedef struct packed {
    logic                in_run;
    time_t               run_start;
    logic [METRIC_W-1:0] cand_rho;
    time_t               cand_time;
    logic [ANG_W-1:0]    cand_angle;
    logic                cand_branch;
    time_t               cand_start;
    time_t               cand_end;
    logic                cand_open;
    logic [METRIC_W-1:0] last_peak;
    logic [METRIC_W-1:0] thr_run;
  } tracker_t;

  typedef struct packed {
    logic [COUNT_W-1:0] count;
    time_t              proj;
    logic [SUM_P_W-1:0] sum_p;
    logic [ANG_W-1:0]   angle0;
    logic [SUM_A_W-1:0] sum_angle;
  } streak_t;

  tracker_t                tr        [NUM_PAIRS];
  streak_t                 cs        [NUM_PAIRS];

  // ---------------------------------------------------------------------------
  // Highest recent peak and per-sample snapshot
  // ---------------------------------------------------------------------------
  // The snapshot is taken with pair 0 of every sample, while both rings rest,
  // so every pair of that sample is judged against the same values.
  logic     [METRIC_W-1:0] group_max [        3];
  logic     [METRIC_W-1:0] all_max;
  logic     [METRIC_W-1:0] snap_max;
  logic     [METRIC_W-1:0] snap_peak [NUM_PAIRS];
  logic     [ COUNT_W-1:0] snap_count[NUM_PAIRS];
  logic     [METRIC_W-1:0] thr_valid;

  always_ff @(posedge clk) begin
    for (int g = 0; g < 3; g++) begin
      logic [METRIC_W-1:0] m;
      m = tr[4*g].last_peak;
      for (int k = 1; k < 4; k++) begin
        if (tr[4*g+k].last_peak > m) begin
          m = tr[4*g+k].last_peak;
        end
      end
      group_max[g] <= m;
    end
  end

  always_comb begin
    all_max = group_max[0];
    if (group_max[1] > all_max) begin
      all_max = group_max[1];
    end
    if (group_max[2] > all_max) begin
      all_max = group_max[2];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      snap_max <= '0;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        snap_peak[p]  <= '0;
        snap_count[p] <= '0;
      end
    end else if (met_valid && met_pair == 4'd0) begin
      snap_max <= all_max;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        snap_peak[p]  <= tr[p].last_peak;
        snap_count[p] <= cs[p].count;
      end
    end
  end

  // Threshold factor, registered so that the configuration port does not
  // reach the multipliers in the same cycle. A landing takes effect a cycle
  // later, so at most one metric after it still sees the old factor.
  logic [7:0] threshold;

  always_ff @(posedge clk) begin
    threshold <= acq_cfg.threshold;
  end

  logic [METRIC_W+7:0] thr_valid_product;

  assign thr_valid_product = snap_max * threshold;

  always_ff @(posedge clk) begin
    thr_valid <= thr_valid_product[METRIC_W+7:8];
  end

  // ---------------------------------------------------------------------------
  // Stage 1: comparisons against the tracker state of the pair
  // ---------------------------------------------------------------------------
  // While stage 1 holds a pair, that pair is at the head and the arriving one
  // is next to it.
  logic        [METRIC_W-1:0] met_thr_run;
  logic        [METRIC_W-1:0] met_cand_rho;
  time_t                      met_cand_time;
  logic                       s1_valid;
  logic        [         3:0] s1_pair;
  time_t                      s1_time;
  logic        [METRIC_W-1:0] s1_rho;
  logic signed [   ANG_W-1:0] s1_angle;
  logic                       s1_branch;
  logic                       s1_above;
  logic                       s1_higher;
  logic                       s1_due;

  assign met_thr_run   = s1_valid ? tr[1].thr_run : tr[0].thr_run;
  assign met_cand_rho  = s1_valid ? tr[1].cand_rho : tr[0].cand_rho;
  assign met_cand_time = s1_valid ? tr[1].cand_time : tr[0].cand_time;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= met_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_pair   <= met_pair;
    s1_time   <= met_time;
    s1_rho    <= met_rho;
    s1_angle  <= met_angle + ANG_W'(nco_corr <<< met_pair[3:2]);
    s1_branch <= met_branch;
    s1_above  <= met_rho >= met_thr_run;
    s1_higher <= met_rho > met_cand_rho;
    s1_due    <= met_time - met_cand_time == pair_period(met_pair) >> 1;
  end

  // ---------------------------------------------------------------------------
  // Stage 1 logic: pulse run, candidate and emission
  // ---------------------------------------------------------------------------
  tracker_t head;
  tracker_t head_next;
  logic     above;
  time_t    run_start_next;
  logic     new_cand;
  logic     emit;
  time_t    cand_start_next;
  time_t    cand_end_next;
  logic     cand_open_next;

  assign head = tr[0];

  always_comb begin
    above           = s1_above;
    run_start_next  = (above && !head.in_run) ? s1_time : head.run_start;
    new_cand        = s1_higher;
    emit            = !new_cand && s1_due;
    cand_start_next = head.cand_start;
    cand_end_next   = head.cand_end;
    cand_open_next  = head.cand_open;
    if (new_cand) begin
      cand_start_next = above ? run_start_next : s1_time;
      cand_end_next   = s1_time;
      cand_open_next  = above;
    end else if (head.cand_open) begin
      if (above) begin
        cand_end_next = s1_time;
      end else begin
        cand_open_next = 1'b0;
      end
    end
  end

  always_comb begin
    head_next           = head;
    head_next.in_run    = above;
    head_next.run_start = run_start_next;
    if (emit) begin
      head_next.cand_rho   = '0;
      head_next.cand_time  = s1_time;
      head_next.cand_start = s1_time;
      head_next.cand_end   = s1_time;
      head_next.cand_open  = 1'b0;
      head_next.last_peak  = head.cand_rho;
    end else begin
      if (new_cand) begin
        head_next.cand_rho    = s1_rho;
        head_next.cand_time   = s1_time;
        head_next.cand_angle  = s1_angle;
        head_next.cand_branch = s1_branch;
      end
      head_next.cand_start = cand_start_next;
      head_next.cand_end   = cand_end_next;
      head_next.cand_open  = cand_open_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: emitted peak, run threshold for the next one
  // ---------------------------------------------------------------------------
  logic                       s2_valid;
  logic        [         3:0] s2_pair;
  logic        [METRIC_W-1:0] s2_peak;
  logic                       s2_first;
  time_t                      s2_cand_time;
  time_t                      s2_start;
  time_t                      s2_end;
  time_t                      s2_guard;
  logic signed [   ANG_W-1:0] s2_angle;
  logic                       s2_branch;
  logic        [METRIC_W+7:0] thr_run_product;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid && emit;
    end
  end

  always_ff @(posedge clk) begin
    s2_pair      <= s1_pair;
    s2_peak      <= head.cand_rho;
    s2_first     <= head.last_peak == '0;
    s2_cand_time <= head.cand_time;
    s2_start     <= cand_start_next;
    s2_end       <= cand_end_next;
    s2_guard     <= pair_guard(s1_pair);
    s2_angle     <= head.cand_angle;
    s2_branch    <= head.cand_branch;
  end

  assign thr_run_product = s2_peak * threshold;

  // Tracker ring. The run threshold of the stage 2 pair is written where that
  // pair went in the cycle before, one place further on if the ring turns.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        tr[p] <= '0;
      end
    end else begin
      if (s1_valid) begin
        for (int p = 0; p < NUM_PAIRS - 1; p++) begin
          tr[p] <= tr[p+1];
        end
        tr[NUM_PAIRS-1] <= head_next;
      end
      if (s2_valid && s1_valid) begin
        tr[NUM_PAIRS-2].thr_run <= thr_run_product[METRIC_W+7:8];
      end else if (s2_valid) begin
        tr[NUM_PAIRS-1].thr_run <= thr_run_product[METRIC_W+7:8];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: pulse run clipped to Ng either side of the candidate, validity
  // ---------------------------------------------------------------------------
  // Noise near the threshold can stretch a run far from the pulse, so only Ng
  // samples either side of the candidate count. The first peak of a pair has
  // no threshold yet and takes the candidate's own position.
  time_t                      run_before;
  time_t                      run_after;
  logic                       ck_valid;
  logic        [         3:0] ck_pair;
  logic        [METRIC_W-1:0] ck_peak;
  logic                       ck_good;
  time_t                      ck_cand_time;
  time_t                      ck_before;
  time_t                      ck_after;
  logic signed [   ANG_W-1:0] ck_angle;
  logic                       ck_branch;

  assign run_before = s2_cand_time - s2_start;
  assign run_after  = s2_end - s2_cand_time;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ck_valid <= 1'b0;
    end else begin
      ck_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    ck_pair      <= s2_pair;
    ck_peak      <= s2_peak;
    ck_good      <= (s2_peak != '0) && (s2_peak >= thr_valid);
    ck_cand_time <= s2_cand_time;
    ck_angle     <= s2_angle;
    ck_branch    <= s2_branch;
    if (s2_first) begin
      ck_before <= '0;
      ck_after  <= '0;
    end else begin
      ck_before <= (run_before > s2_guard) ? s2_guard : run_before;
      ck_after  <= (run_after > s2_guard) ? s2_guard : run_after;
    end
  end

  logic                       hf_valid;
  logic        [         3:0] hf_pair;
  logic        [METRIC_W-1:0] hf_peak;
  logic                       hf_good;
  time_t                      hf_start;
  time_t                      hf_width;
  time_t                      hf_cand_time;
  logic        [   BIN_W-1:0] hf_lead;
  logic        [   BIN_W-1:0] hf_trail;
  logic signed [   ANG_W-1:0] hf_angle;
  logic                       hf_branch;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      hf_valid <= 1'b0;
    end else begin
      hf_valid <= ck_valid;
    end
  end

  always_ff @(posedge clk) begin
    hf_pair      <= ck_pair;
    hf_peak      <= ck_peak;
    hf_good      <= ck_good;
    hf_start     <= ck_cand_time - ck_before;
    hf_width     <= ck_before + ck_after;
    hf_cand_time <= ck_cand_time;
    hf_lead      <= BIN_W'(ck_before);
    hf_trail     <= BIN_W'(ck_after);
    hf_angle     <= ck_angle;
    hf_branch    <= ck_branch;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pk_valid <= 1'b0;
    end else begin
      pk_valid <= hf_valid && hf_good;
    end
  end

  always_ff @(posedge clk) begin
    pk_pair  <= hf_pair;
    pk_lead  <= hf_lead;
    pk_trail <= hf_trail;
  end

  // Pulse center
  logic                       s3_valid;
  logic        [         3:0] s3_pair;
  logic        [METRIC_W-1:0] s3_peak;
  logic                       s3_good;
  time_t                      s3_center;
  time_t                      s3_cand_time;
  logic signed [   ANG_W-1:0] s3_angle;
  logic                       s3_branch;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= hf_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_pair      <= hf_pair;
    s3_peak      <= hf_peak;
    s3_good      <= hf_good;
    s3_center    <= hf_start + (hf_width >> 1);
    s3_cand_time <= hf_cand_time;
    s3_angle     <= hf_angle;
    s3_branch    <= hf_branch;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: projection of the pair
  // ---------------------------------------------------------------------------
  // The streak ring turns with every pair visit in stage 5, emitted or not.
  // The pair of stage 3 is as many places from the head as stages 4 and 5
  // hold visits.
  localparam int VISIT_STAGES = 6;

  logic  [VISIT_STAGES-1:0] visit;
  logic                     s4_visit;
  logic                     s5_visit;
  time_t                    s3_proj;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      visit <= '0;
    end else begin
      visit <= {visit[VISIT_STAGES-2:0], s1_valid};
    end
  end

  assign s4_visit = visit[VISIT_STAGES-2];
  assign s5_visit = visit[VISIT_STAGES-1];

  always_comb begin
    if (s5_visit) begin
      s3_proj = cs[2].proj;
    end else if (s4_visit) begin
      s3_proj = cs[1].proj;
    end else begin
      s3_proj = cs[0].proj;
    end
  end

  logic                       s4_valid;
  logic        [         3:0] s4_pair;
  logic        [METRIC_W-1:0] s4_peak;
  logic                       s4_good;
  time_t                      s4_center;
  time_t                      s4_cand_time;
  logic signed [   ANG_W-1:0] s4_angle;
  logic                       s4_branch;
  time_t                      s4_expected;
  time_t                      s4_tol;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s4_pair      <= s3_pair;
    s4_peak      <= s3_peak;
    s4_good      <= s3_good;
    s4_center    <= s3_center;
    s4_cand_time <= s3_cand_time;
    s4_angle     <= s3_angle;
    s4_branch    <= s3_branch;
    s4_expected  <= s3_proj + pair_period(s3_pair);
    s4_tol       <= pair_guard(s3_pair) >> 2;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: deviation from the projection, better pairs
  // ---------------------------------------------------------------------------
  logic signed [  TIME_W-1:0] deviation;
  logic                       better;
  logic                       s5_valid;
  logic        [         3:0] s5_pair;
  logic        [METRIC_W-1:0] s5_peak;
  logic                       s5_good;
  logic                       s5_better;
  logic                       s5_near;
  logic signed [ SUM_P_W-1:0] s5_place_expected;
  logic signed [ SUM_P_W-1:0] s5_place_center;
  time_t                      s5_center;
  logic signed [   ANG_W-1:0] s5_angle;
  logic                       s5_branch;
  time_t                      s5_expected;

  always_comb begin
    deviation = signed'(s4_center - s4_expected);
    better    = 1'b0;
    for (int q = 0; q < NUM_PAIRS; q++) begin
      if (4'(q) != s4_pair && snap_count[q] >= COUNT_W'(2) && snap_peak[q] > s4_peak) begin
        better = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    s5_pair           <= s4_pair;
    s5_peak           <= s4_peak;
    s5_good           <= s4_good;
    s5_better         <= better;
    s5_near           <= (deviation <= signed'(s4_tol)) && (deviation >= -signed'(s4_tol));
    s5_place_expected <= SUM_P_W'(signed'(s4_cand_time - s4_expected));
    s5_place_center   <= SUM_P_W'(signed'(s4_cand_time - s4_center));
    s5_center         <= s4_center;
    s5_angle          <= s4_angle;
    s5_branch         <= s4_branch;
    s5_expected       <= s4_expected;
  end

  // ---------------------------------------------------------------------------
  // Stage 5 logic: streak update
  // ---------------------------------------------------------------------------
  streak_t                   streak;
  streak_t                   streak_next;
  logic        [COUNT_W-1:0] s5_count;
  time_t                     s5_proj;
  logic signed [SUM_P_W-1:0] s5_sum_p;
  logic signed [  ANG_W-1:0] s5_angle0;
  logic signed [SUM_A_W-1:0] s5_sum_angle;
  logic        [COUNT_W-1:0] count_next;
  time_t                     proj_next;
  logic signed [SUM_P_W-1:0] sum_p_next;
  logic signed [  ANG_W-1:0] angle0_next;
  logic signed [SUM_A_W-1:0] sum_angle_next;
  logic signed [  ANG_W-1:0] angle_step;

  assign streak       = cs[0];
  assign s5_count     = streak.count;
  assign s5_proj      = streak.proj;
  assign s5_sum_p     = streak.sum_p;
  assign s5_angle0    = streak.angle0;
  assign s5_sum_angle = streak.sum_angle;

  always_comb begin
    angle_step     = s5_angle - s5_angle0;
    count_next     = s5_count;
    proj_next      = s5_proj;
    sum_p_next     = s5_sum_p;
    angle0_next    = s5_angle0;
    sum_angle_next = s5_sum_angle;
    if (!s5_good) begin
      count_next = '0;
    end else if (s5_count != '0 && s5_near) begin
      count_next = (s5_count == '1) ? s5_count : s5_count + 1'b1;
      proj_next  = s5_expected;
      if (s5_count < COUNT_W'(MAX_PLACE)) begin
        sum_p_next = s5_sum_p + s5_place_expected;
      end
      if (s5_count < avg_count) begin
        sum_angle_next = s5_sum_angle + SUM_A_W'(angle_step);
      end
    end else begin
      count_next     = COUNT_W'(1);
      proj_next      = s5_center;
      sum_p_next     = s5_place_center;
      angle0_next    = s5_angle;
      sum_angle_next = '0;
    end
  end

  always_comb begin
    streak_next = streak;
    if (s5_valid) begin
      streak_next.count     = count_next;
      streak_next.proj      = proj_next;
      streak_next.sum_p     = sum_p_next;
      streak_next.angle0    = angle0_next;
      streak_next.sum_angle = sum_angle_next;
    end
  end

  // Streak ring
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        cs[p] <= '0;
      end
    end else if (s5_visit) begin
      for (int p = 0; p < NUM_PAIRS - 1; p++) begin
        cs[p] <= cs[p+1];
      end
      cs[NUM_PAIRS-1] <= streak_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: qualified pair, placement sum and angle
  // ---------------------------------------------------------------------------
  logic                        s6_valid;
  logic        [          3:0] s6_pair;
  logic        [ METRIC_W-1:0] s6_peak;
  time_t                       s6_proj;
  logic signed [  SUM_P_W-1:0] s6_sum_p;
  logic        [  RECIP_W-1:0] s6_recip;
  logic signed [    ANG_W-1:0] s6_angle0;
  logic signed [  SUM_A_W-1:0] s6_avg_step;
  logic                        s6_branch;
  logic                        s7_branch;
  logic                        s7_valid;
  logic        [          3:0] s7_pair;
  logic        [ METRIC_W-1:0] s7_peak;
  time_t                       s7_base;
  logic signed [PRODUCT_W-1:0] s7_place;
  logic signed [    ANG_W-1:0] s7_angle;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s6_valid <= 1'b0;
      s7_valid <= 1'b0;
    end else begin
      s6_valid <= s5_valid && s5_good && (count_next >= need) && !s5_better;
      s7_valid <= s6_valid;
    end
  end

  always_ff @(posedge clk) begin
    s6_pair <= s5_pair;
    s6_peak <= s5_peak;
    s6_proj <= proj_next;
    s6_sum_p <= sum_p_next;
    s6_recip <= place_recip((count_next > COUNT_W'(MAX_PLACE)) ? COUNT_W'(MAX_PLACE) : count_next);
    s6_angle0 <= angle0_next;
    s6_avg_step <= sum_angle_next >>> avg_log2;
    s6_branch <= s5_branch;
  end

  // ---------------------------------------------------------------------------
  // Stage 7: placement average, window base, averaged angle
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    s7_pair   <= s6_pair;
    s7_peak   <= s6_peak;
    s7_base   <= s6_proj + pair_period(s6_pair) + (pair_guard(s6_pair) >> 1) + time_t'(1);
    s7_place  <= PRODUCT_W'(s6_sum_p) * signed'(PRODUCT_W'(s6_recip));
    s7_angle  <= s6_angle0 + ANG_W'(s6_avg_step);
    s7_branch <= s6_branch;
  end

  // ---------------------------------------------------------------------------
  // Output: next window start, Ng/2 into the guard after the next pulse
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ev_valid <= 1'b0;
    end else begin
      ev_valid <= s7_valid;
    end
  end

  always_ff @(posedge clk) begin
    ev_pair   <= s7_pair;
    ev_start  <= s7_base + time_t'(s7_place >>> 16);
    ev_angle  <= s7_angle - ANG_W'(nco_corr <<< s7_pair[3:2]);
    ev_metric <= s7_peak;
    ev_branch <= s7_branch;
  end

endmodule
