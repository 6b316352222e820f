// =============================================================================
// jcs_pkg.sv : shared widths, types and helper functions
// =============================================================================
package jcs_pkg;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // verilog_format: off
  localparam int MAX_BRANCHES = 2;
  localparam int BRANCH_W     = 1;

  localparam int ADC_W        = 12;  // real IF sample
  localparam int SMP_W        = 16;  // Fs sample I and Q after the Farrow stage
  localparam int FFT_W        = 18;  // FFT word I and Q
  localparam int EXP_W        = 5;   // block exponent
  localparam int OUT_W        = 16;  // equalized I and Q
  localparam int CSI_W        = 12;

  localparam int NCO_W        = 32;  // NCO phase increment per 8 Fs sample
  localparam int RATE_W       = 24;  // Farrow rate offset, 2^-32 of nominal per LSB
  localparam int FRAC_BITS    = 12;  // timing fractions, 1/4096 Fs sample
  localparam int STEP_W       = 13;  // Farrow phase step, 1/4096 Fs sample
  localparam int SHIFT_W      = 12;  // integer window shift, Fs samples
  localparam int ACC_W        = 25;  // A(n) modulo 8192 samples, 1/4096 sample
  localparam int TERR_W       = 24;  // timing error and r, Fs samples Q11.12
  localparam int ANG_W        = 18;  // angle, 2^18 LSB per turn
  localparam int IOFF_W       = 6;   // integer carrier offset, carrier spacings

  localparam int SYM_W        = 16;
  localparam int CAR_W        = 13;  // carrier index 0 .. K-1
  localparam int BIN_W        = 13;  // sample or bin index 0 .. N-1
  localparam int GEN_W        = 8;   // configuration generation
  localparam int BANK_W       = 2;
  localparam int NUM_BANKS    = 3;

  localparam int LFSR_W       = 11;
  localparam int NUM_SEGMENTS = 13;
  localparam int SPACING_W    = 5;
  localparam int PSHIFT_W     = 4;
  localparam int BOOST_W      = 12;  // pilot amplitude, unsigned Q2.10
  localparam int CP_ADDR_W    = 9;   // one bank holds 64 + 128 + 256 entries
  localparam int CP_BANK_WORDS = 448;
  localparam int CP_LEN_W     = 9;

  localparam int GRID_N       = 2048;
  localparam int GRID_W       = 11;
  localparam int GAIN_W       = 16;
  localparam int METRIC_W     = 16;

  localparam int TDATA_W      = 64;
  localparam int TUSER_W      = 42;
  localparam int PADDR_W      = 12;
  localparam int PDATA_W      = 32;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Mode, guard and synchronization state
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MODE_1 = 2'd0,  // 2K
    MODE_2 = 2'd1,  // 4K
    MODE_3 = 2'd2   // 8K
  } mode_e;

  typedef enum logic [1:0] {
    GUARD_1_4  = 2'd0,
    GUARD_1_8  = 2'd1,
    GUARD_1_16 = 2'd2,
    GUARD_1_32 = 2'd3
  } guard_e;

  typedef enum logic [2:0] {
    ST_SEARCH = 3'd0,
    ST_FREQ   = 3'd1,
    ST_PHASE  = 3'd2,
    ST_TRACK  = 3'd3,
    ST_LOCKED = 3'd4
  } sync_state_e;

  typedef enum logic [1:0] {
    GAIN_AUTO        = 2'd0,
    GAIN_FORCE_ACQ   = 2'd1,
    GAIN_FORCE_TRACK = 2'd2
  } gain_force_e;

  // ---------------------------------------------------------------------------
  // Symbol descriptor
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic lock;        // first symbol after lock
    logic drop;        // a symbol before this one was dropped
    logic restart;     // first symbol after a soft restart or reacquisition
    logic commit;      // first symbol of a new configuration generation
    logic branch_set;  // branch set differs from the previous symbol
    logic timing;      // window or channel jumped within the pilot store span
  } disc_t;

  typedef struct packed {
    logic [SYM_W-1:0]          symbol;
    mode_e                     mode;
    guard_e                    guard;
    logic signed [SHIFT_W-1:0] shift;       // window shift applied at this window
    logic [ACC_W-1:0]          acc;         // A(n)
    logic [GEN_W-1:0]          generation;
    logic [BANK_W-1:0]         bank;        // pilot configuration bank
    logic [MAX_BRANCHES-1:0]   branches;    // branch set of this window
    logic [1:0]                pattern;     // window count modulo the pattern period P
    disc_t                     disc;
  } desc_t;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [GAIN_W-1:0] t_kp;  // timing proportional
    logic [GAIN_W-1:0] t_kd;  // timing differential (Farrow rate)
    logic [GAIN_W-1:0] c_kp;  // carrier proportional
    logic [GAIN_W-1:0] c_ki;  // carrier integral
    logic [GAIN_W-1:0] r_k;   // guard-centering step
  } gains_t;

  typedef struct packed {
    logic [15:0] terr_thr;    // timing error, Q4.12 samples
    logic [15:0] cerr_thr;    // carrier error, ANG_W LSB
    logic [15:0] energy_thr;  // pilot-pattern energy ratio, Q4.12
    logic [3:0]  lock_count;  // consecutive good symbols to lock
    logic [3:0]  loss_count;  // consecutive bad symbols to lose lock
  } lock_cfg_t;

  typedef struct packed {
    logic [7:0] threshold;  // adaptive threshold factor, Q0.8
    logic [3:0] confirm;    // consecutive consistent peaks
    logic [3:0] average;    // pulse centers averaged, log2
  } acq_cfg_t;

  // Banked per generation, selected by desc_t.bank
  typedef struct packed {
    logic [SPACING_W-1:0]                spacing;
    logic [PSHIFT_W-1:0]                 shift;
    logic [LFSR_W-1:0]                   poly;
    logic [2:0][NUM_SEGMENTS-1:0][LFSR_W-1:0] seeds;  // per mode
    logic [BOOST_W-1:0]                  boost;
    logic [2:0][CP_LEN_W-1:0]            cp_len;   // per mode
  } pilot_cfg_t;

  typedef struct packed {
    logic                    enable;
    logic [MAX_BRANCHES-1:0] branch_en;
    gain_force_e             gain_force;
    logic [NCO_W-1:0]        if_word;
    gains_t                  gain_acq;
    gains_t                  gain_trk;
    logic [11:0][1:0]        delay;         // Smith delay per mode*4 + guard
    lock_cfg_t               lock;
    acq_cfg_t                acq;
    logic [7:0]              gc_threshold;  // significant path, Q0.8 of the peak power
    logic [7:0]              coh_threshold; // branch pilot coherence, Q0.8
    logic [15:0]             csi_scale;     // CSI per unit of combined channel power
    logic [7:0]              loss_strobes;  // missed strobes before a branch is lost
    logic [GEN_W-1:0]        generation;
    logic [BANK_W-1:0]       bank;
  } jcs_cfg_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [3:0] fft_log2(mode_e mode);
    return 4'(11 + int'(mode));
  endfunction

  function automatic logic [BIN_W:0] fft_size(mode_e mode);
    return (BIN_W + 1)'(2048) << mode;
  endfunction

  function automatic logic [BIN_W-1:0] guard_len(mode_e mode, guard_e guard);
    return BIN_W'((32'd2048 << mode) >> (2 + int'(guard)));
  endfunction

  function automatic logic [CAR_W-1:0] num_carriers(mode_e mode);
    return CAR_W'((32'd1404 << mode) + 32'd1);
  endfunction

  function automatic logic [CP_ADDR_W-1:0] cp_base(mode_e mode);
    case (mode)
      MODE_1:  return CP_ADDR_W'(0);
      MODE_2:  return CP_ADDR_W'(64);
      default: return CP_ADDR_W'(192);
    endcase
  endfunction

  function automatic logic [3:0] pair_index(mode_e mode, guard_e guard);
    return {mode, guard};
  endfunction

endpackage
