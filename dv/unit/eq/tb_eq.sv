// =============================================================================
// tb_eq.sv : jcs_eq unit testbench driven by a command file
// =============================================================================
module tb_eq;
  import jcs_pkg::*;

  parameter int BRANCHES = 1;

  localparam longint WATCHDOG = 64'd5_000_000;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic                 clk;
  logic                 rst_n;
  logic   [TDATA_W-1:0] tdata;
  logic   [TUSER_W-1:0] tuser;
  logic                 tlast;
  logic                 tvalid;
  logic                 tready;
  longint               cycle = 0;

  jcs_cfg_if cfg_if ();
  jcs_ctl_if ctl_if ();
  jcs_car_if rot_if ();
  jcs_cplx_if grid_if ();
  jcs_stat_if stat_if ();

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  jcs_eq #(
      .BRANCHES(BRANCHES)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg_if.unit),
      .ctl          (ctl_if.unit),
      .rot          (rot_if.dst),
      .grid         (grid_if.src),
      .stat         (stat_if.eq),
      .m_axis_tdata (tdata),
      .m_axis_tuser (tuser),
      .m_axis_tlast (tlast),
      .m_axis_tvalid(tvalid),
      .m_axis_tready(tready)
  );

  // ---------------------------------------------------------------------------
  // Log, stream sink and grid sink
  // ---------------------------------------------------------------------------
  int fd_out;
  int tready_mode;
  int tready_prob;
  int packet_beats = 0;
  int errors = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  always_ff @(posedge clk) begin
    case (tready_mode)
      0:       tready <= ($urandom_range(255) < tready_prob);
      1:       tready <= 1'b0;
      default: tready <= 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_beats <= 0;
      if (tvalid) begin
        $display("ERROR: TVALID high in reset at cycle %0d", cycle);
        errors <= errors + 1;
      end
    end else if (tvalid && tready) begin
      $fdisplay(fd_out, "B %0d %h %h %0d", cycle, tdata, tuser, tlast);
      packet_beats <= tlast ? 0 : packet_beats + 1;
    end
  end

  int grid_hold = 0;

  always_ff @(posedge clk) begin
    grid_if.ready <= (grid_hold == 0) && ($urandom_range(3) != 0);
    if (rst_n && grid_if.valid && grid_if.ready) begin
      $fdisplay(fd_out, "G %0d %0d %0d %0d %0d %0d", cycle, grid_if.index, grid_if.i, grid_if.q,
                grid_if.exponent, grid_if.last);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (stat_if.ev_symbol_out) $fdisplay(fd_out, "V %0d out", cycle);
      if (stat_if.ev_drop_unlocked) $fdisplay(fd_out, "V %0d unlocked", cycle);
      if (stat_if.ev_drop_busy) $fdisplay(fd_out, "V %0d busy", cycle);
      if (stat_if.ev_drop_flush) $fdisplay(fd_out, "V %0d flush", cycle);
    end
  end

  // Noise weights taken by each pass
  always_ff @(posedge clk) begin
    if (rst_n && u_dut.accept) begin
      for (int b = 0; b < BRANCHES; b++) begin
        $fdisplay(fd_out, "NW %0d %0d %0d %0d %0d", cycle, b, u_dut.noise_weight[b],
                  $signed(u_dut.noise_weight_exponent[b]), u_dut.measured[b]);
      end
    end
  end

  // Cycles from the last beat of a pass to the end of its weight update
  longint last_eos = 0;
  longint noise_latency = 0;
  logic   pass_gap = 1'b0;

  always_ff @(posedge clk) begin
    if (rot_if.valid && rot_if.eos) begin
      last_eos <= cycle;
      pass_gap <= 1'b1;
    end else if (rot_if.valid && rot_if.sos) begin
      pass_gap <= 1'b0;
    end
    if (rst_n && pass_gap && u_dut.noise_busy && (cycle - last_eos > noise_latency)) begin
      noise_latency <= cycle - last_eos;
    end
  end

  // Rotated store entries that needed one more exponent bit
  int raises = 0;

  always_ff @(posedge clk) begin
    if (u_dut.u_est.u_rotate.stage_valid[u_dut.u_est.u_rotate.STAGES-1]
        && u_dut.u_est.u_rotate.overflow) begin
      raises <= raises + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Command interpreter
  // ---------------------------------------------------------------------------
  int    fd_in;
  int    gap_prob = 0;
  string command;
  string path;

  task automatic idle_rot();
    rot_if.valid   <= 1'b0;
    rot_if.sos     <= 1'b0;
    rot_if.eos     <= 1'b0;
    rot_if.sp      <= 1'b0;
    rot_if.sp_sign <= 1'b0;
    rot_if.cp      <= 1'b0;
  endtask

  task automatic restart_pulse();
    cfg_if.restart <= 1'b1;
    $fdisplay(fd_out, "RS %0d", cycle);
    @(posedge clk);
    cfg_if.restart <= 1'b0;
  endtask

  task automatic hard_reset();
    rst_n <= 1'b0;
    $fdisplay(fd_out, "RR %0d", cycle);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // P symbol mode shift bank branches disc beats cut acc r generation, then
  // one line per beat. jcs_pilot passes A + r in desc.acc.
  task automatic drive_pass();
    int    symbol;
    int    mode;
    int    shift;
    int    bank;
    int    branches;
    int    disc;
    int    beats;
    int    cut;
    int    branch;
    int    index;
    int    value_i;
    int    value_q;
    int    exponent;
    int    sp;
    int    sign;
    int    cp;
    int    acc;
    int    offset;
    int    generation;
    desc_t desc;
    void'($fscanf(
        fd_in,
        "%d %d %d %d %d %d %d %d %d %d %d",
        symbol,
        mode,
        shift,
        bank,
        branches,
        disc,
        beats,
        cut,
        acc,
        offset,
        generation
    ));
    desc            = '0;
    desc.symbol     = SYM_W'(symbol);
    desc.mode       = mode_e'(mode);
    desc.shift      = SHIFT_W'(shift);
    desc.bank       = BANK_W'(bank);
    desc.branches   = MAX_BRANCHES'(branches);
    desc.disc       = disc_t'(disc);
    desc.acc        = ACC_W'(acc + offset);
    desc.generation = GEN_W'(generation);
    ctl_if.r <= TERR_W'(offset);
    $fdisplay(fd_out, "PS %0d %0d", cycle, symbol);
    for (int n = 0; n < beats; n++) begin
      void'($fscanf(
          fd_in, "%d %d %d %d %d %d %d %d", branch, index, value_i, value_q, exponent, sp, sign, cp
      ));
      if (cut >= 0 && n >= cut) begin
        if (n == cut) begin
          idle_rot();
          restart_pulse();
        end
        continue;
      end
      while ($urandom_range(
          255
      ) < gap_prob) begin
        idle_rot();
        @(posedge clk);
      end
      rot_if.valid    <= 1'b1;
      rot_if.sos      <= (n == 0);
      rot_if.eos      <= (n == beats - 1);
      rot_if.branch   <= BRANCH_W'(branch);
      rot_if.index    <= CAR_W'(index);
      rot_if.i        <= FFT_W'(value_i);
      rot_if.q        <= FFT_W'(value_q);
      rot_if.exponent <= EXP_W'(exponent);
      rot_if.desc     <= desc;
      rot_if.sp       <= sp[0];
      rot_if.sp_sign  <= sign[0];
      rot_if.cp       <= cp[0];
      @(posedge clk);
    end
    idle_rot();
  endtask

  initial begin
    int value_a;
    int value_b;
    int value_c;
    int value_d;
    pilot_cfg_t bank_cfg;
    tready_mode            = 2;
    tready_prob            = 255;
    rst_n                  = 1'b0;
    cfg_if.cfg             = '0;
    cfg_if.pilot           = '0;
    cfg_if.land            = 1'b0;
    cfg_if.restart         = 1'b0;
    ctl_if.state           = ST_SEARCH;
    ctl_if.nco_corr        = '0;
    ctl_if.rate            = '0;
    ctl_if.cmd_valid       = 1'b0;
    ctl_if.shift           = '0;
    ctl_if.step            = '0;
    ctl_if.r               = '0;
    ctl_if.sp_phase        = '0;
    ctl_if.sp_phase_ok     = 1'b0;
    ctl_if.timing_jump     = 1'b0;
    ctl_if.branch_good     = '1;
    ctl_if.primary         = '0;
    ctl_if.profile_symbols = '0;
    ctl_if.error_done      = 1'b0;
    ctl_if.error_symbol    = '0;
    ctl_if.error_jump      = 1'b0;
    rot_if.branch          = '0;
    rot_if.index           = '0;
    rot_if.i               = '0;
    rot_if.q               = '0;
    rot_if.exponent        = '0;
    rot_if.desc            = '0;
    cfg_if.cfg.csi_scale   = 16'h0100;
    idle_rot();
    if (!$value$plusargs("stim=%s", path)) begin
      $fatal(1, "no +stim");
    end
    fd_in = $fopen(path, "r");
    if (!$value$plusargs("out=%s", path)) begin
      $fatal(1, "no +out");
    end
    fd_out = $fopen(path, "w");
    if (fd_in == 0 || fd_out == 0) begin
      $fatal(1, "cannot open the command or log file");
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    while ($fscanf(
        fd_in, "%s", command
    ) == 1) begin
      case (command)
        "C": begin
          void'($fscanf(fd_in, "%d %d %d %d", value_a, value_b, value_c, value_d));
          bank_cfg              = cfg_if.pilot[value_a];
          bank_cfg.spacing      = SPACING_W'(value_b);
          bank_cfg.shift        = PSHIFT_W'(value_c);
          bank_cfg.boost        = BOOST_W'(value_d);
          cfg_if.pilot[value_a] = bank_cfg;
        end
        "S": begin
          void'($fscanf(fd_in, "%d", value_a));
          ctl_if.state <= sync_state_e'(value_a);
          $fdisplay(fd_out, "ST %0d %0d", cycle, value_a);
        end
        "N": begin
          void'($fscanf(fd_in, "%d", value_a));
          ctl_if.nco_corr <= NCO_W'(value_a);
          $fdisplay(fd_out, "NC %0d %0d", cycle, value_a);
        end
        "Q": begin
          void'($fscanf(fd_in, "%d", value_a));
          ctl_if.branch_good <= MAX_BRANCHES'(value_a);
          $fdisplay(fd_out, "BG %0d %0d", cycle, value_a);
        end
        "Y": begin
          void'($fscanf(fd_in, "%d", value_a));
          ctl_if.primary <= BRANCH_W'(value_a);
          $fdisplay(fd_out, "PR %0d %0d", cycle, value_a);
        end
        "Z": begin
          void'($fscanf(fd_in, "%d", value_a));
          ctl_if.profile_symbols <= 2'(value_a);
          $fdisplay(fd_out, "SP %0d %0d", cycle, value_a);
        end
        "J": begin
          void'($fscanf(fd_in, "%d %d", value_a, value_b));
          ctl_if.error_symbol <= SYM_W'(value_a);
          ctl_if.error_jump   <= value_b[0];
          ctl_if.error_done   <= 1'b1;
          $fdisplay(fd_out, "EJ %0d %0d %0d", cycle, value_a, value_b);
          @(posedge clk);
          ctl_if.error_done <= 1'b0;
        end
        "T": begin
          void'($fscanf(fd_in, "%d %d", value_a, value_b));
          tready_mode = value_a;
          tready_prob = value_b;
        end
        "G": begin
          void'($fscanf(fd_in, "%d", value_a));
          gap_prob = value_a;
        end
        "W": begin
          void'($fscanf(fd_in, "%d", value_a));
          repeat (value_a) @(posedge clk);
        end
        "P": drive_pass();
        "R": begin
          void'($fscanf(fd_in, "%d", value_a));
          while (packet_beats < value_a) @(posedge clk);
          restart_pulse();
        end
        "X": begin
          void'($fscanf(fd_in, "%d", value_a));
          while (packet_beats < value_a) @(posedge clk);
          hard_reset();
        end
        "K": begin
          void'($fscanf(fd_in, "%d %d", value_a, value_b));
          cfg_if.cfg.csi_scale  <= 16'(value_a);
          cfg_if.cfg.generation <= GEN_W'(value_b);
        end
        "H": begin
          void'($fscanf(fd_in, "%d", value_a));
          grid_hold = value_a;
        end
        "E": break;
        default: $fatal(1, "unknown command %s", command);
      endcase
    end

    $fdisplay(fd_out, "END %0d", cycle);
    $fclose(fd_out);
    if (errors != 0) begin
      $display("ERROR: %0d testbench errors", errors);
      $fatal(1, "testbench errors");
    end
    $display("rotator exponent raises: %0d", raises);
    $display("noise update latency: %0d", noise_latency);
    $display("simulation done at cycle %0d", cycle);
    $finish;
  end

endmodule
