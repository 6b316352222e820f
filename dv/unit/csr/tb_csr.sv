// =============================================================================
// tb_csr.sv : unit testbench for jcs_csr
// =============================================================================
`timescale 1ns / 1ps

module tb_csr;
  import jcs_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map as documented
  // ---------------------------------------------------------------------------
  localparam logic [11:0] CTRL = 12'h000;
  localparam logic [11:0] CMD = 12'h004;
  localparam logic [11:0] IF_WORD = 12'h010;
  localparam logic [11:0] PILOT = 12'h040;
  localparam logic [11:0] LFSR_POLY = 12'h044;
  localparam logic [11:0] CP_LEN_M1 = 12'h048;
  localparam logic [11:0] CP_LEN_M2 = 12'h04C;
  localparam logic [11:0] CP_LEN_M3 = 12'h050;
  localparam logic [11:0] SEED_BASE = 12'h400;
  localparam logic [11:0] GAIN_ACQ_T = 12'h100;
  localparam logic [11:0] GAIN_ACQ_C = 12'h104;
  localparam logic [11:0] GAIN_ACQ_R = 12'h108;
  localparam logic [11:0] GAIN_TRK_T = 12'h110;
  localparam logic [11:0] GAIN_TRK_C = 12'h114;
  localparam logic [11:0] GAIN_TRK_R = 12'h118;
  localparam logic [11:0] DELAY = 12'h120;
  localparam logic [11:0] LOCK_ERR = 12'h130;
  localparam logic [11:0] LOCK_PATTERN = 12'h134;
  localparam logic [11:0] ACQ = 12'h140;
  localparam logic [11:0] GUARD_CENTER = 12'h144;
  localparam logic [11:0] BRANCH_LOSS = 12'h148;
  localparam logic [11:0] COHERENCE = 12'h14C;
  localparam logic [11:0] CSI_SCALE = 12'h150;
  localparam logic [11:0] SYNC_STATUS = 12'h200;
  localparam logic [11:0] CARRIER_OFFSET = 12'h204;
  localparam logic [11:0] TIMING_RATE = 12'h208;
  localparam logic [11:0] WINDOW_OFFSET = 12'h20C;
  localparam logic [11:0] GUARD_OFFSET = 12'h210;
  localparam logic [11:0] CFG_STATUS = 12'h214;
  localparam logic [11:0] COMMIT_ERROR = 12'h218;
  localparam logic [11:0] CNT_WINDOWS = 12'h300;
  localparam logic [11:0] IRQ_RAW = 12'h380;
  localparam logic [11:0] IRQ_ENABLE = 12'h384;
  localparam logic [11:0] IRQ_STATUS = 12'h388;
  localparam logic [11:0] TABLE = 12'h800;

  localparam int CNT_COMMITS = 6;
  localparam int CNT_REFUSED = 7;
  localparam int TABLE_WORDS = 448;
  localparam int CLEAR_CYCLES = 448;
  localparam int REFRESH_CYCLES = 3 * 448;
  localparam int DRAIN_CYCLES = 491_520;
  localparam int WATCHDOG = 4_000_000;

  typedef enum int {
    K_RW,
    K_RO,
    K_W1C,
    K_CMD
  } kind_e;

  typedef struct {
    logic [11:0] addr;
    string       name;
    kind_e       kind;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_t;

  reg_t regs[$];

  function automatic void add(logic [11:0] addr, string name, kind_e kind, logic [31:0] reset,
                              logic [31:0] mask);
    reg_t r;
    r.addr  = addr;
    r.name  = name;
    r.kind  = kind;
    r.reset = reset;
    r.mask  = mask;
    regs.push_back(r);
  endfunction

  function automatic logic [11:0] seed_addr(int mode, int segment);
    return SEED_BASE + 12'(64 * mode) + 12'(4 * segment);
  endfunction

  function automatic void build_map();
    add(CTRL, "CTRL", K_RW, 32'h0000_0030, 32'h0000_0331);
    add(CMD, "CMD", K_CMD, 32'h0, 32'h0);
    add(IF_WORD, "IF_WORD", K_RW, 32'h3000_0000, 32'hFFFF_FFFF);
    add(PILOT, "PILOT", K_RW, 32'h0555_030C, 32'h0FFF_0F1F);
    add(LFSR_POLY, "LFSR_POLY", K_RW, 32'h0, 32'h0000_07FF);
    add(CP_LEN_M1, "CP_LEN_M1", K_RW, 32'h0, 32'h0000_01FF);
    add(CP_LEN_M2, "CP_LEN_M2", K_RW, 32'h0, 32'h0000_01FF);
    add(CP_LEN_M3, "CP_LEN_M3", K_RW, 32'h0, 32'h0000_01FF);
    for (int m = 0; m < 3; m++) begin
      for (int s = 0; s < 13; s++) begin
        add(seed_addr(m, s), $sformatf("SEED_M%0d_%0d", m + 1, s), K_RW, 32'h0, 32'h0000_07FF);
      end
    end
    add(GAIN_ACQ_T, "GAIN_ACQ_T", K_RW, 32'h2000_3000, 32'hFFFF_FFFF);
    add(GAIN_ACQ_C, "GAIN_ACQ_C", K_RW, 32'h1000_0400, 32'hFFFF_FFFF);
    add(GAIN_ACQ_R, "GAIN_ACQ_R", K_RW, 32'h0000_2000, 32'h0000_FFFF);
    add(GAIN_TRK_T, "GAIN_TRK_T", K_RW, 32'h1000_2000, 32'hFFFF_FFFF);
    add(GAIN_TRK_C, "GAIN_TRK_C", K_RW, 32'h0C00_0200, 32'hFFFF_FFFF);
    add(GAIN_TRK_R, "GAIN_TRK_R", K_RW, 32'h0000_0400, 32'h0000_FFFF);
    add(DELAY, "DELAY", K_RW, 32'h00AA_AAAA, 32'h00FF_FFFF);
    add(LOCK_ERR, "LOCK_ERR", K_RW, 32'h2000_2000, 32'hFFFF_FFFF);
    add(LOCK_PATTERN, "LOCK_PATTERN", K_RW, 32'h0802_1400, 32'h0F0F_FFFF);
    add(ACQ, "ACQ", K_RW, 32'h0000_1380, 32'h0000_FFFF);
    add(GUARD_CENTER, "GUARD_CENTER", K_RW, 32'h0000_0010, 32'h0000_00FF);
    add(BRANCH_LOSS, "BRANCH_LOSS", K_RW, 32'h0000_0004, 32'h0000_00FF);
    add(COHERENCE, "COHERENCE", K_RW, 32'h0000_0040, 32'h0000_00FF);
    add(CSI_SCALE, "CSI_SCALE", K_RW, 32'h0000_0100, 32'h0000_FFFF);
    add(SYNC_STATUS, "SYNC_STATUS", K_RO, 32'h0, 32'h0);
    add(CARRIER_OFFSET, "CARRIER_OFFSET", K_RO, 32'h0, 32'h0);
    add(TIMING_RATE, "TIMING_RATE", K_RO, 32'h0, 32'h0);
    add(WINDOW_OFFSET, "WINDOW_OFFSET", K_RO, 32'h0, 32'h0);
    add(GUARD_OFFSET, "GUARD_OFFSET", K_RO, 32'h0, 32'h0);
    add(CFG_STATUS, "CFG_STATUS", K_RO, 32'h0002_0000, 32'h0);
    add(COMMIT_ERROR, "COMMIT_ERROR", K_RO, 32'h0, 32'h0);
    for (int c = 0; c < 8; c++) begin
      add(CNT_WINDOWS + 12'(4 * c), $sformatf("COUNTER%0d", c), K_RO, 32'h0, 32'h0);
    end
    add(IRQ_RAW, "IRQ_RAW", K_W1C, 32'h0, 32'h0000_00FF);
    add(IRQ_ENABLE, "IRQ_ENABLE", K_RW, 32'h0, 32'h0000_00FF);
    add(IRQ_STATUS, "IRQ_STATUS", K_RO, 32'h0, 32'h0);
  endfunction

  function automatic int find_reg(logic [11:0] addr);
    foreach (regs[i]) begin
      if (regs[i].addr == addr) begin
        return i;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  jcs_cfg_if cfg ();
  jcs_sync_if sync ();
  jcs_stat_if stat ();

  always #5 clk = !clk;

  jcs_csr u_dut (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr),
    .irq    (irq),
    .cfg    (cfg),
    .sync   (sync),
    .stat   (stat)
  );

  int errors = 0;
  int cycle = 0;
  bit reset_watch = 1'b1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // PREADY is low in every reset cycle after the first edge that sampled
  // rst_n low. In the cycle rst_n falls it can still complete a transfer.
  bit reset_sampled = 1'b0;

  always @(posedge clk) begin
    reset_sampled <= !rst_n;
  end

  always @(negedge clk) begin
    if (!rst_n && reset_sampled && pready) begin
      $display("ERROR: PREADY high during reset at cycle %0d", cycle);
      errors++;
    end
  end

  task automatic fail(string msg);
    $display("ERROR: %s (cycle %0d)", msg, cycle);
    errors++;
  endtask

  task automatic check32(string what, logic [31:0] got, logic [31:0] exp);
    if (got !== exp) begin
      fail($sformatf("%s: got 0x%08h, expected 0x%08h", what, got, exp));
    end
  endtask

  // Every stimulus changes 1 ns after a rising edge
  task automatic tick(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus for the status and sync inputs
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    sync.running          = 1'b0;
    sync.collecting       = 1'b0;
    sync.boundary         = 1'b0;
    sync.symbol           = '0;
    sync.mode             = MODE_1;
    sync.guard            = GUARD_1_4;
    sync.shift_applied    = '0;
    sync.step_applied     = '0;
    sync.acc              = '0;
    stat.state            = ST_SEARCH;
    stat.lock_timing      = 1'b0;
    stat.lock_carrier     = 1'b0;
    stat.lock_pattern     = 1'b0;
    stat.ev_lock          = 1'b0;
    stat.ev_unlock        = 1'b0;
    stat.carrier_offset   = '0;
    stat.timing_rate      = '0;
    stat.guard_offset     = '0;
    stat.mode             = MODE_1;
    stat.guard            = GUARD_1_4;
    stat.pair_valid       = 1'b0;
    stat.window_offset    = '0;
    stat.branch_active    = '0;
    stat.ev_branch_lost   = '0;
    stat.ev_pair_change   = 1'b0;
    stat.ev_window        = 1'b0;
    stat.ev_window_cut    = 1'b0;
    stat.ev_overrun       = 1'b0;
    stat.ev_pass          = 1'b0;
    stat.ev_symbol_out    = 1'b0;
    stat.ev_drop_unlocked = 1'b0;
    stat.ev_drop_busy     = 1'b0;
    stat.ev_drop_flush    = 1'b0;
    cfg.tbl_rd            = 1'b0;
    cfg.tbl_bank          = '0;
    cfg.tbl_addr          = '0;
  endtask

  task automatic apply_reset(int cycles = 5);
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    tick(cycles);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // APB bus-functional model
  // ---------------------------------------------------------------------------
  // One process drives every transfer, and the tasks below only hand it a
  // request, which keeps the code of each call small. A request is made 1 ns
  // after an edge; the task returns 1 ns after the edge that completed the
  // transfer with PSEL low, so two calls in a row run back to back.
  bit          bfm_req = 1'b0;
  bit          bfm_write;
  logic [11:0] bfm_addr;
  logic [31:0] bfm_wdata;
  logic [ 3:0] bfm_strb;
  logic [31:0] bfm_rdata;
  bit          bfm_err;
  int          bfm_waits;

  always begin
    wait (bfm_req);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = bfm_write;
    paddr   = bfm_addr;
    pwdata  = bfm_write ? bfm_wdata : 32'($urandom);
    pstrb   = bfm_write ? bfm_strb : 4'h0;
    tick();
    penable   = 1'b1;
    bfm_waits = 0;
    while (!pready) begin
      tick();
      bfm_waits++;
      if (bfm_waits > 10_000) begin
        fail($sformatf("APB transfer to 0x%03h never completed", bfm_addr));
        break;
      end
    end
    bfm_rdata = prdata;
    bfm_err   = pslverr;
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    bfm_req = 1'b0;
  end

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int waits);
    bfm_write = write;
    bfm_addr  = addr;
    bfm_wdata = data;
    bfm_strb  = strb;
    bfm_req   = 1'b1;
    wait (!bfm_req);
    rdata = bfm_rdata;
    err   = bfm_err;
    waits = bfm_waits;
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                    bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit          err;
    int          waits;
    apb(1'b1, addr, data, strb, rdata, err, waits);
    if (err != expect_err) begin
      fail($sformatf("write 0x%03h: PSLVERR %0d, expected %0d", addr, err, expect_err));
    end
  endtask

  task automatic rd(logic [11:0] addr, output logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    int waits;
    apb(1'b0, addr, '0, '0, data, err, waits);
    if (err != expect_err) begin
      fail($sformatf("read 0x%03h: PSLVERR %0d, expected %0d", addr, err, expect_err));
    end
  endtask

  task automatic rd_check(logic [11:0] addr, logic [31:0] exp, string what = "");
    logic [31:0] data;
    rd(addr, data);
    check32($sformatf("read 0x%03h %s", addr, what), data, exp);
  endtask

  // ---------------------------------------------------------------------------
  // Reference model of the register file
  // ---------------------------------------------------------------------------
  logic [31:0] model         [logic         [11:0]];
  logic [12:0] table_shadow  [TABLE_WORDS];
  logic [12:0] table_active  [TABLE_WORDS];
  logic [12:0] table_retiring[TABLE_WORDS];
  int          generation;
  int          bank_active;
  int          bank_shadow;
  int          bank_retiring;
  int          commits;
  int          refused;

  function automatic void model_reset();
    foreach (regs[i]) begin
      if (regs[i].kind == K_RW) begin
        model[regs[i].addr] = regs[i].reset;
      end
    end
    foreach (table_shadow[i]) begin
      table_shadow[i]   = '0;
      table_active[i]   = '0;
      table_retiring[i] = '0;
    end
    generation    = 0;
    bank_active   = 0;
    bank_shadow   = 1;
    bank_retiring = 2;
    commits       = 0;
    refused       = 0;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result = old;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) begin
        result[lane*8+:8] = data[lane*8+:8];
      end
    end
    return result;
  endfunction

  function automatic void model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    int i = find_reg(addr);
    if (i >= 0 && regs[i].kind == K_RW) begin
      model[addr] = merge(model[addr], data, strb) & regs[i].mask;
    end
  endfunction

  task automatic mwr(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    wr(addr, data, strb);
    model_write(addr, data, strb);
  endtask

  function automatic jcs_cfg_t model_cfg(logic [31:0] m[logic [11:0]]);
    jcs_cfg_t c;
    c.enable        = m[CTRL][0];
    c.branch_en     = m[CTRL][5:4];
    c.gain_force    = gain_force_e'(m[CTRL][9:8]);
    c.if_word       = m[IF_WORD];
    c.gain_acq.t_kp = m[GAIN_ACQ_T][15:0];
    c.gain_acq.t_kd = m[GAIN_ACQ_T][31:16];
    c.gain_acq.c_kp = m[GAIN_ACQ_C][15:0];
    c.gain_acq.c_ki = m[GAIN_ACQ_C][31:16];
    c.gain_acq.r_k  = m[GAIN_ACQ_R][15:0];
    c.gain_trk.t_kp = m[GAIN_TRK_T][15:0];
    c.gain_trk.t_kd = m[GAIN_TRK_T][31:16];
    c.gain_trk.c_kp = m[GAIN_TRK_C][15:0];
    c.gain_trk.c_ki = m[GAIN_TRK_C][31:16];
    c.gain_trk.r_k  = m[GAIN_TRK_R][15:0];
    for (int p = 0; p < 12; p++) begin
      c.delay[p] = m[DELAY][2*p+:2];
    end
    c.lock.terr_thr   = m[LOCK_ERR][15:0];
    c.lock.cerr_thr   = m[LOCK_ERR][31:16];
    c.lock.energy_thr = m[LOCK_PATTERN][15:0];
    c.lock.lock_count = m[LOCK_PATTERN][19:16];
    c.lock.loss_count = m[LOCK_PATTERN][27:24];
    c.acq.threshold   = m[ACQ][7:0];
    c.acq.confirm     = m[ACQ][11:8];
    c.acq.average     = m[ACQ][15:12];
    c.gc_threshold    = m[GUARD_CENTER][7:0];
    c.coh_threshold   = m[COHERENCE][7:0];
    c.csi_scale       = m[CSI_SCALE][15:0];
    c.loss_strobes    = m[BRANCH_LOSS][7:0];
    c.generation      = GEN_W'(generation);
    c.bank            = BANK_W'(bank_active);
    return c;
  endfunction

  function automatic pilot_cfg_t model_pilot(logic [31:0] m[logic [11:0]]);
    pilot_cfg_t p;
    p.spacing   = m[PILOT][4:0];
    p.shift     = m[PILOT][11:8];
    p.boost     = m[PILOT][27:16];
    p.poly      = m[LFSR_POLY][10:0];
    p.cp_len[0] = m[CP_LEN_M1][8:0];
    p.cp_len[1] = m[CP_LEN_M2][8:0];
    p.cp_len[2] = m[CP_LEN_M3][8:0];
    for (int mode = 0; mode < 3; mode++) begin
      for (int s = 0; s < 13; s++) begin
        p.seeds[mode][s] = m[seed_addr(mode, s)][10:0];
      end
    end
    return p;
  endfunction

  // Expected active configuration, updated when the model lands a commit
  logic [31:0] landed[logic [11:0]];

  function automatic bit model_valid(logic [31:0] m[logic [11:0]], output logic [5:0] reasons);
    int spacing = int'(m[PILOT][4:0]);
    int shift = int'(m[PILOT][11:8]);
    reasons = '0;
    reasons[0] = !(spacing == shift || spacing == 2 * shift || spacing == 3 * shift ||
                   spacing == 4 * shift);
    reasons[1] = shift < 3;
    reasons[2] = m[CP_LEN_M1][8:0] > 64;
    reasons[3] = m[CP_LEN_M2][8:0] > 128;
    reasons[4] = m[CP_LEN_M3][8:0] > 256;
    for (int p = 0; p < 12; p++) begin
      reasons[5] |= m[DELAY][2*p+:2] == 2'd0;
    end
    return reasons == '0;
  endfunction

  // Every model delay from 1 to 3 symbols
  function automatic logic [31:0] random_delay();
    logic [31:0] value = '0;
    for (int p = 0; p < 12; p++) begin
      value[2*p+:2] = 2'(1 + $urandom % 3);
    end
    return value;
  endfunction

  function automatic void model_land();
    int old_active = bank_active;
    landed        = model;
    generation    = (generation + 1) % 256;
    bank_active   = bank_shadow;
    bank_shadow   = bank_retiring;
    bank_retiring = old_active;
    table_retiring = table_active;
    table_active  = table_shadow;
    commits++;
  endfunction

  function automatic pilot_cfg_t dut_pilot(int bank);
    return cfg.pilot[bank];
  endfunction

  task automatic check_active(string what);
    jcs_cfg_t   exp_cfg;
    pilot_cfg_t exp_pilot;
    exp_cfg   = model_cfg(landed);
    exp_pilot = model_pilot(landed);
    if (cfg.cfg !== exp_cfg) begin
      fail($sformatf("%s: active configuration\n  got %h\n  exp %h", what, cfg.cfg, exp_cfg));
    end
    if (dut_pilot(bank_active) !== exp_pilot) begin
      fail($sformatf(
           "%s: active pilot bank %0d\n  got %h\n  exp %h",
           what,
           bank_active,
           dut_pilot(
             bank_active
           ),
           exp_pilot
           ));
    end
  endtask

  task automatic check_shadow_readback(string what);
    foreach (regs[i]) begin
      if (regs[i].kind == K_RW) begin
        rd_check(regs[i].addr, model[regs[i].addr], {what, " ", regs[i].name});
      end
    end
  endtask

  task automatic check_counter(int index, int exp, string what);
    rd_check(CNT_WINDOWS + 12'(4 * index), 32'(exp), what);
  endtask

  // Wait for cfg.land; returns the number of cycles waited
  task automatic wait_land(output int cycles, input int limit = 2000);
    cycles = 0;
    while (!cfg.land && cycles < limit) begin
      tick();
      cycles++;
    end
  endtask

  int last_boundary = 0;

  task automatic pulse_boundary();
    last_boundary = cycle;
    sync.boundary = 1'b1;
    tick();
    sync.boundary = 1'b0;
  endtask

  task automatic wait_tables_idle();
    logic [31:0] status;
    do begin
      rd(CFG_STATUS, status);
    end while (status[17]);
  endtask

  task automatic random_config();
    mwr(IF_WORD, $urandom);
    mwr(GAIN_ACQ_T, $urandom);
    mwr(GAIN_TRK_C, $urandom);
    mwr(DELAY, random_delay());
    mwr(LOCK_PATTERN, $urandom);
    mwr(ACQ, $urandom);
    mwr(CTRL, $urandom & 32'h0000_0031 | 32'h0000_0100 * ($urandom % 3));
    mwr(LFSR_POLY, $urandom);
    mwr(seed_addr($urandom % 3, $urandom % 13), $urandom);
    mwr(seed_addr($urandom % 3, $urandom % 13), $urandom);
    mwr(COHERENCE, $urandom);
    mwr(CSI_SCALE, $urandom);
    mwr(PILOT, {4'h0, 12'($urandom), 4'h0, 4'd4, 3'b0, 5'd16});
    mwr(CP_LEN_M1, $urandom % 65);
    mwr(CP_LEN_M2, $urandom % 129);
    mwr(CP_LEN_M3, $urandom % 257);
  endtask

  // ---------------------------------------------------------------------------
  // Test: reset values, access types, PSTRB, PSLVERR
  // ---------------------------------------------------------------------------
  task automatic test_regs();
    logic [31:0] data;
    logic [31:0] pattern;
    logic [11:0] unmapped[$];

    // Reset values, CFG_STATUS first while the tables are being cleared
    rd_check(CFG_STATUS, 32'h0002_0000, "reset value of CFG_STATUS");
    wait_tables_idle();
    foreach (regs[i]) begin
      rd(regs[i].addr, data);
      check32({"reset value of ", regs[i].name}, data,
              (regs[i].addr == CFG_STATUS) ? 32'h0 : regs[i].reset);
    end

    // Access types
    foreach (regs[i]) begin
      pattern = $urandom;
      unique case (regs[i].kind)
        K_RW: begin
          mwr(regs[i].addr, pattern);
          rd_check(regs[i].addr, pattern & regs[i].mask, {"RW ", regs[i].name});
          mwr(regs[i].addr, ~pattern);
          rd_check(regs[i].addr, ~pattern & regs[i].mask, {"RW ", regs[i].name});
        end
        K_RO: begin
          rd(regs[i].addr, data);
          wr(regs[i].addr, ~data, 4'hF, 1'b1);
          rd_check(regs[i].addr, data, {"RO ", regs[i].name});
        end
        K_W1C: begin
          wr(regs[i].addr, 32'hFFFF_FFFF);
          rd_check(regs[i].addr, 32'h0, {"W1C ", regs[i].name});
        end
        K_CMD: begin
          wr(regs[i].addr, 32'h0);
          rd_check(regs[i].addr, 32'h0, {"CMD ", regs[i].name});
        end
      endcase
    end

    // Byte lanes
    foreach (regs[i]) begin
      if (regs[i].kind == K_RW) begin
        for (int strb = 0; strb < 16; strb++) begin
          pattern = $urandom;
          mwr(regs[i].addr, pattern, 4'(strb));
          rd_check(regs[i].addr, model[regs[i].addr], $sformatf(
                   "PSTRB %b %s", 4'(strb), regs[i].name));
        end
      end
    end

    // Unmapped addresses answer PSLVERR and read zero
    unmapped = '{
      12'h008,
      12'h00C,
      12'h014,
      12'h03C,
      12'h054,
      12'h07C,
      12'h0B4,
      12'h0B8,
      12'h0BC,
      12'h0C0,
      12'h10C,
      12'h11C,
      12'h124,
      12'h138,
      12'h154,
      12'h080,
      12'h0B0,
      12'h3FC,
      12'h434,
      12'h438,
      12'h43C,
      12'h474,
      12'h4B4,
      12'h4C0,
      12'h4FC,
      12'h500,
      12'h402,
      12'h1FC,
      12'h21C,
      12'h2FC,
      12'h320,
      12'h37C,
      12'h38C,
      12'h7FC,
      12'hF00,
      12'hFFC,
      12'h001,
      12'h002,
      12'h003,
      12'h011,
      12'h302,
      12'h801,
      12'hEFE
    };
    foreach (unmapped[i]) begin
      rd(unmapped[i], data, 1'b1);
      check32($sformatf("unmapped read 0x%03h", unmapped[i]), data, 32'h0);
      wr(unmapped[i], $urandom, 4'hF, 1'b1);
    end
    for (int k = 0; k < 64; k++) begin
      logic [11:0] addr = 12'h600 + 12'($urandom % 12'h200);
      rd(addr, data, 1'b1);
    end
    for (int k = 0; k < 64; k++) begin
      logic [11:0] addr = 12'h400 + 12'($urandom % 12'h100);
      bit hole = (addr[1:0] != 2'b00) || (addr[7:6] == 2'd3) || (addr[5:2] > 4'd12);
      rd(addr, data, hole);
      if (hole) begin
        wr(addr, $urandom, 4'hF, 1'b1);
      end
    end
    check_shadow_readback("after unmapped writes");
    check_active("no commit");

    // Random traffic, then everything read back
    for (int k = 0; k < 300; k++) begin
      int i = $urandom % regs.size();
      if (regs[i].kind == K_RW) begin
        mwr(regs[i].addr, $urandom, 4'($urandom));
      end
    end
    check_shadow_readback("after random traffic");
  endtask

  // ---------------------------------------------------------------------------
  // Test: shadow bank and commit sequencer
  // ---------------------------------------------------------------------------
  task automatic commit_at_boundary(string what);
    int cycles;
    sync.collecting = 1'b1;
    wr(CMD, 32'h1);
    tick(20);
    if (cfg.land) begin
      fail({what, ": landed before the boundary"});
    end
    check_active({what, " before boundary"});
    pulse_boundary();
    if (!cfg.land) begin
      fail({what, ": no land in the cycle after the boundary"});
    end
    model_land();
    check_active({what, " after boundary"});
    tick();
    if (cfg.land) begin
      fail({what, ": land longer than one cycle"});
    end
  endtask

  task automatic test_commit();
    logic [31:0] data;
    logic [ 5:0] reasons;
    int          cycles;

    wait_tables_idle();
    irq_setup();

    // Landing at a boundary
    random_config();
    check_shadow_readback("pending");
    check_active("pending");
    commit_at_boundary("boundary");
    wait_tables_idle();
    check_counter(CNT_COMMITS, commits, "commits");
    rd_check(CFG_STATUS, {14'b0, 1'b0, 1'b0, 5'b0, 2'(bank_active), 8'(generation)}, "status");
    expect_irq(8'h08, "landed");

    // Without a boundary, a request waits for the drain interval after the
    // last boundary, then lands at once
    random_config();
    sync.collecting = 1'b0;
    wr(CMD, 32'h1);
    wait_land(cycles, DRAIN_CYCLES + 10);
    if (cycle != last_boundary + DRAIN_CYCLES + 1) begin
      fail($sformatf(
           "idle landing at cycle %0d, expected %0d", cycle, last_boundary + DRAIN_CYCLES + 1));
    end
    model_land();
    check_active("idle landing after the drain interval");
    wait_tables_idle();

    // With no boundary since, it lands in the cycle after the request
    random_config();
    fork
      wr(CMD, 32'h1);
      begin
        wait_land(cycles, 10);
        if (cycles != 2) begin
          fail($sformatf("idle landing took %0d cycles", cycles));
        end
      end
    join
    model_land();
    check_active("idle landing");
    wait_tables_idle();

    // Boundaries after the last landing do not hold an idle landing back,
    // because their windows used the bank that stays active
    sync.collecting = 1'b1;
    tick(10);
    pulse_boundary();
    tick(10);
    pulse_boundary();
    sync.collecting = 1'b0;
    random_config();
    fork
      wr(CMD, 32'h1);
      begin
        wait_land(cycles, 10);
        if (cycles != 2) begin
          fail($sformatf("idle landing after boundaries took %0d cycles", cycles));
        end
      end
    join
    model_land();
    check_active("idle landing after boundaries");
    wait_tables_idle();

    // A soft restart ends the drain interval
    commit_at_boundary("before restart");
    wait_tables_idle();
    random_config();
    sync.collecting = 1'b0;
    wr(CMD, 32'h1);
    tick(20);
    check_active("waiting for the drain interval");
    wr(CMD, 32'h2);
    wait_land(cycles, 10);
    if (!cfg.land) begin
      fail("no landing after the restart");
    end
    model_land();
    check_active("idle landing after a restart");
    wait_tables_idle();

    // Two requests merge into one landing
    sync.collecting = 1'b1;
    random_config();
    wr(CMD, 32'h1);
    mwr(IF_WORD, $urandom);
    wr(CMD, 32'h1);
    mwr(GAIN_TRK_R, $urandom);
    pulse_boundary();
    model_land();
    check_active("merged");
    tick(5);
    pulse_boundary();
    tick(2);
    check_active("no second landing");
    wait_tables_idle();
    check_counter(CNT_COMMITS, commits, "merged commits");

    // Refused configurations
    refuse_case("shift 2", PILOT, 32'h0555_0208, 6'b000010);
    refuse_case("spacing 10 shift 3", PILOT, 32'h0555_030A, 6'b000001);
    refuse_case("spacing 16 shift 3", PILOT, 32'h0555_0310, 6'b000001);
    refuse_case("spacing 15 shift 3 (P = 5)", PILOT, 32'h0555_030F, 6'b000001);
    refuse_case("shift 2 spacing 12", PILOT, 32'h0555_020C, 6'b000011);
    refuse_case("mode 1 table 65", CP_LEN_M1, 32'd65, 6'b000100);
    refuse_case("mode 2 table 129", CP_LEN_M2, 32'd129, 6'b001000);
    refuse_case("mode 3 table 257", CP_LEN_M3, 32'd257, 6'b010000);
    refuse_case("shift 1 spacing 2", PILOT, 32'h0555_0102, 6'b000010);
    refuse_case("delay of pair 0 zero", DELAY, 32'h00AA_AAA8, 6'b100000);
    refuse_case("delay of pair 11 zero", DELAY, 32'h002A_AAAA, 6'b100000);
    refuse_case("delay of every pair zero", DELAY, 32'h0000_0000, 6'b100000);

    // A valid commit after a refusal clears the error status
    mwr(PILOT, 32'h0555_0309);
    mwr(CP_LEN_M1, 64);
    mwr(CP_LEN_M2, 128);
    mwr(CP_LEN_M3, 256);
    commit_at_boundary("after refusal");
    rd_check(COMMIT_ERROR, 32'h0, "error cleared");
    wait_tables_idle();

    // A shadow write in the landing cycle goes to the new shadow only
    random_config();
    wr(CMD, 32'h1);
    data          = $urandom;
    psel          = 1'b1;
    penable       = 1'b0;
    pwrite        = 1'b1;
    paddr         = IF_WORD;
    pwdata        = data;
    pstrb         = 4'hF;
    sync.boundary = 1'b1;
    tick();
    sync.boundary = 1'b0;
    penable       = 1'b1;
    model_land();
    if (!cfg.land) begin
      fail("landing-cycle write: no landing");
    end
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    model_write(IF_WORD, data, 4'hF);
    check_active("write in landing cycle");
    rd_check(IF_WORD, data, "write in landing cycle kept in shadow");
    wait_tables_idle();
    commit_at_boundary("landing-cycle write lands next");
    wait_tables_idle();

    // A request in the landing cycle stays pending for the next opportunity
    random_config();
    wr(CMD, 32'h1);
    psel          = 1'b1;
    penable       = 1'b0;
    pwrite        = 1'b1;
    paddr         = CMD;
    pwdata        = 32'h1;
    pstrb         = 4'hF;
    sync.boundary = 1'b1;
    tick();
    sync.boundary = 1'b0;
    penable       = 1'b1;
    model_land();
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    check_active("request in landing cycle");
    rd(CFG_STATUS, data);
    if (!data[16]) begin
      fail("request in landing cycle was lost");
    end
    mwr(GUARD_CENTER, $urandom);
    wait_tables_idle();
    pulse_boundary();
    model_land();
    check_active("request in landing cycle lands next");
    wait_tables_idle();
    check_counter(CNT_COMMITS, commits, "commits");
    check_counter(CNT_REFUSED, refused, "refused");
    sync.collecting = 1'b0;
  endtask

  task automatic refuse_case(string what, logic [11:0] addr, logic [31:0] value, logic [5:0] exp);
    logic [31:0] saved;
    logic [ 5:0] reasons;
    saved = model[addr];
    mwr(addr, value);
    void'(model_valid(model, reasons));
    if (reasons != exp) begin
      fail($sformatf("%s: testbench reasons %b, expected %b", what, reasons, exp));
    end
    wr(IRQ_RAW, 32'hFF);
    sync.collecting = 1'b1;
    wr(CMD, 32'h1);
    tick(3);
    pulse_boundary();
    if (cfg.land) begin
      fail({what, ": refused configuration landed"});
    end
    refused++;
    tick(3);
    check_active({what, " refused"});
    rd_check(COMMIT_ERROR, 32'(exp), {what, " error status"});
    rd_check(CFG_STATUS, {14'b0, 2'b00, 5'b0, 2'(bank_active), 8'(generation)}, {what, " status"});
    check_counter(CNT_REFUSED, refused, {what, " refused count"});
    if (!irq) begin
      fail({what, ": irq low after a refusal"});
    end
    expect_irq(8'h10, {what, " irq"});
    mwr(addr, saved);
  endtask

  // ---------------------------------------------------------------------------
  // Interrupt helpers
  // ---------------------------------------------------------------------------
  task automatic irq_setup();
    mwr(IRQ_ENABLE, 32'hFF);
    wr(IRQ_RAW, 32'hFF);
  endtask

  task automatic expect_irq(logic [7:0] bits, string what);
    logic [31:0] data;
    rd(IRQ_RAW, data);
    if ((data[7:0] & bits) != bits) begin
      fail($sformatf("%s: IRQ_RAW 0x%02h lacks 0x%02h", what, data[7:0], bits));
    end
    wr(IRQ_RAW, 32'(bits));
  endtask

  // ---------------------------------------------------------------------------
  // Test: counters and interrupts
  // ---------------------------------------------------------------------------
  task automatic pulse_event(int source);
    unique case (source)
      0:       stat.ev_lock = 1'b1;
      1:       stat.ev_unlock = 1'b1;
      2:       stat.ev_pair_change = 1'b1;
      5:       stat.ev_drop_busy = 1'b1;
      6:       stat.ev_branch_lost = 2'b10;
      7:       stat.ev_overrun = 1'b1;
      default: ;
    endcase
    tick();
    stat.ev_lock        = 1'b0;
    stat.ev_unlock      = 1'b0;
    stat.ev_pair_change = 1'b0;
    stat.ev_drop_busy   = 1'b0;
    stat.ev_branch_lost = '0;
    stat.ev_overrun     = 1'b0;
  endtask

  int expected_count   [8];

  // Random event pulses, counted by the testbench as they are driven
  bit events_on = 1'b0;

  // Windows counted at a boundary whose pass has not reached jcs_eq. A soft
  // restart adds them to CNT_DROP_FLUSH in the cycle after its pulse, with a
  // boundary reported in that cycle, and a pass in the restart cycle is lost.
  int flight = 0;
  bit restart_seen = 1'b0;

  always @(posedge clk) begin
    #2;
    if (events_on) begin
      // jcs_acq never gives a boundary and a cut window in one cycle
      stat.ev_window        = ($urandom % 3) == 0;
      stat.ev_window_cut    = !stat.ev_window && ($urandom % 9) == 0;
      stat.ev_pass          = (flight > 0) && ($urandom % 3) != 0;
      stat.ev_symbol_out    = ($urandom % 4) == 0;
      stat.ev_drop_unlocked = ($urandom % 5) == 0;
      stat.ev_drop_busy     = ($urandom % 7) == 0;
      stat.ev_drop_flush    = ($urandom % 11) == 0;
      stat.ev_unlock        = ($urandom % 13) == 0;
      expected_count[0] += int'(stat.ev_window) + int'(stat.ev_window_cut);
      expected_count[1] += int'(stat.ev_symbol_out);
      expected_count[2] += int'(stat.ev_drop_unlocked);
      expected_count[3] += int'(stat.ev_drop_busy);
      expected_count[4] += int'(stat.ev_drop_flush) + int'(stat.ev_window_cut);
      expected_count[5] += int'(stat.ev_unlock);
    end
    if (!rst_n) begin
      flight       = 0;
      restart_seen = 1'b0;
    end else begin
      flight += int'(stat.ev_window) - int'(stat.ev_pass && !cfg.restart && flight > 0);
      if (restart_seen) begin
        expected_count[4] += flight;
        flight = 0;
      end
      restart_seen = cfg.restart;
    end
  end

  task automatic stop_events();
    events_on             = 1'b0;
    stat.ev_window        = 1'b0;
    stat.ev_window_cut    = 1'b0;
    stat.ev_pass          = 1'b0;
    stat.ev_symbol_out    = 1'b0;
    stat.ev_drop_unlocked = 1'b0;
    stat.ev_drop_busy     = 1'b0;
    stat.ev_drop_flush    = 1'b0;
    stat.ev_unlock        = 1'b0;
    tick(2);
  endtask

  task automatic test_events();
    logic [31:0] data;
    logic [31:0] previous;
    logic [ 7:0] status;

    // Counters under random events
    foreach (expected_count[c]) begin
      expected_count[c] = 0;
    end
    events_on = 1'b1;
    repeat (2000) begin
      tick();
    end
    stop_events();
    for (int c = 0; c < 6; c++) begin
      check_counter(c, expected_count[c], $sformatf("counter %0d", c));
    end

    // A read in the cycle a counter counts returns the value before the count
    rd(CNT_WINDOWS, previous);
    psel           = 1'b1;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = CNT_WINDOWS;
    stat.ev_window = 1'b1;
    tick();
    stat.ev_window = 1'b0;
    penable        = 1'b1;
    if (!pready) begin
      fail("counter read: wait state");
    end
    check32("counter read in the counting cycle", prdata, previous);
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    rd_check(CNT_WINDOWS, previous + 1, "counter after the count");

    // Every interrupt source, with raw, enable, status and irq
    wr(IRQ_ENABLE, 32'h0);
    wr(IRQ_RAW, 32'hFF);
    for (int source = 0; source < 8; source++) begin
      if (source == 3 || source == 4) begin
        continue;
      end
      pulse_event(source);
      tick(2);
      rd_check(IRQ_RAW, 32'(1 << source), $sformatf("raw source %0d", source));
      rd_check(IRQ_STATUS, 32'h0, "masked status with enable 0");
      if (irq) begin
        fail("irq high with enable 0");
      end
      wr(IRQ_ENABLE, 32'(1 << source));
      tick(2);
      if (!irq) begin
        fail($sformatf("irq low for enabled source %0d", source));
      end
      rd_check(IRQ_STATUS, 32'(1 << source), "masked status");
      wr(IRQ_ENABLE, 32'(~(1 << source)) & 32'hFF);
      tick(2);
      if (irq) begin
        fail("irq high with the source masked");
      end
      wr(IRQ_ENABLE, 32'hFF);
      wr(IRQ_RAW, 32'(1 << source), 4'h0);
      rd_check(IRQ_RAW, 32'(1 << source), "W1C with PSTRB 0");
      wr(IRQ_RAW, 32'(~(1 << source)) & 32'hFF);
      rd_check(IRQ_RAW, 32'(1 << source), "W1C of other bits");
      wr(IRQ_RAW, 32'(1 << source));
      rd_check(IRQ_RAW, 32'h0, "W1C");
      tick(2);
      if (irq) begin
        fail("irq high after W1C");
      end
      wr(IRQ_ENABLE, 32'h0);
    end

    // Drops of every cause set the same bit
    wr(IRQ_RAW, 32'hFF);
    stat.ev_drop_unlocked = 1'b1;
    tick();
    stat.ev_drop_unlocked = 1'b0;
    expect_irq(8'h20, "drop unlocked");
    stat.ev_drop_flush = 1'b1;
    tick();
    stat.ev_drop_flush = 1'b0;
    expect_irq(8'h20, "drop flush");
    stat.ev_window_cut = 1'b1;
    tick();
    stat.ev_window_cut = 1'b0;
    expect_irq(8'h20, "cut window");
    stat.ev_branch_lost = 2'b01;
    tick();
    stat.ev_branch_lost = 2'b00;
    expect_irq(8'h40, "branch 0 lost");

    // A bit that sets in the cycle of its write-one-to-clear stays set
    wr(IRQ_RAW, 32'hFF);
    psel            = 1'b1;
    penable         = 1'b0;
    pwrite          = 1'b1;
    paddr           = IRQ_RAW;
    pwdata          = 32'h0000_0081;
    pstrb           = 4'h1;
    stat.ev_overrun = 1'b1;
    tick();
    stat.ev_overrun = 1'b0;
    penable         = 1'b1;
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    rd_check(IRQ_RAW, 32'h80, "set wins over W1C");
    wr(IRQ_RAW, 32'h80);

    // Status inputs are read as they are
    for (int k = 0; k < 50; k++) begin
      stat.state = sync_state_e'($urandom % 5);
      stat.mode = mode_e'($urandom % 3);
      stat.guard = guard_e'($urandom % 4);
      stat.pair_valid = 1'($urandom);
      stat.lock_timing = 1'($urandom);
      stat.lock_carrier = 1'($urandom);
      stat.lock_pattern = 1'($urandom);
      stat.branch_active = 2'($urandom);
      stat.carrier_offset = $urandom;
      stat.timing_rate = 24'($urandom);
      stat.window_offset = 25'($urandom);
      stat.guard_offset = 24'($urandom);
      data = 32'(stat.state) | (32'(stat.mode) << 4) | (32'(stat.guard) << 6) |
             (32'(stat.pair_valid) << 8) | (32'(stat.lock_timing) << 12) |
             (32'(stat.lock_carrier) << 13) | (32'(stat.lock_pattern) << 14) |
             (32'(stat.branch_active) << 16);
      rd_check(SYNC_STATUS, data, "sync status");
      rd_check(CARRIER_OFFSET, stat.carrier_offset, "carrier offset");
      rd_check(TIMING_RATE, {{8{stat.timing_rate[23]}}, stat.timing_rate}, "timing rate");
      rd_check(WINDOW_OFFSET, {7'b0, stat.window_offset}, "window offset");
      rd_check(GUARD_OFFSET, {{8{stat.guard_offset[23]}}, stat.guard_offset}, "guard offset");
    end
    idle_inputs();
  endtask

  // ---------------------------------------------------------------------------
  // Test: continual-pilot tables
  // ---------------------------------------------------------------------------
  task automatic table_write_all();
    for (int i = 0; i < TABLE_WORDS; i++) begin
      logic [12:0] word = 13'($urandom);
      wr(TABLE + 12'(4 * i), {19'($urandom), word});
      table_shadow[i] = word;
    end
  endtask

  task automatic table_check_shadow(string what);
    for (int i = 0; i < TABLE_WORDS; i++) begin
      rd_check(TABLE + 12'(4 * i), 32'(table_shadow[i]), what);
    end
  endtask

  // Reads every word of a bank through the pilot port, one per cycle
  task automatic table_check_port(int bank, logic [12:0] exp[TABLE_WORDS], string what);
    logic [12:0] got[$];
    for (int i = 0; i < TABLE_WORDS + 1; i++) begin
      cfg.tbl_rd   = (i < TABLE_WORDS);
      cfg.tbl_bank = BANK_W'(bank);
      cfg.tbl_addr = CP_ADDR_W'(i);
      tick();
      if (i >= 1) begin
        got.push_back(cfg.tbl_data);
      end
    end
    cfg.tbl_rd = 1'b0;
    // Word i is on tbl_data two cycles after its request
    for (int i = 0; i < TABLE_WORDS; i++) begin
      if (got[i] !== exp[i]) begin
        fail($sformatf(
             "%s: bank %0d word %0d got 0x%04h expected 0x%04h", what, bank, i, got[i], exp[i]));
        break;
      end
    end
  endtask

  task automatic test_tables();
    logic [31:0] rdata;
    bit          err;
    int          waits;
    int          cycles;
    logic [12:0] zeros  [TABLE_WORDS];

    foreach (zeros[i]) begin
      zeros[i] = '0;
    end

    // Cleared after reset, and the clear holds table accesses
    apb(1'b0, TABLE, '0, '0, rdata, err, waits);
    if (waits < CLEAR_CYCLES - 10) begin
      fail($sformatf("table read during the clear waited only %0d cycles", waits));
    end
    check32("table word after reset", rdata, 32'h0);
    table_check_shadow("cleared shadow");
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (b != bank_shadow) begin
        table_check_port(b, zeros, "cleared");
      end
    end

    // Write, read back, partial strobes
    table_write_all();
    table_check_shadow("shadow readback");
    wr(TABLE + 12'h10, 32'h1FFF, 4'h1);
    wr(TABLE + 12'h10, 32'h1FFF, 4'h2);
    wr(TABLE + 12'h10, 32'h1FFF, 4'h0);
    rd_check(TABLE + 12'h10, 32'(table_shadow[4]), "partial strobe changes nothing");
    wr(TABLE + 12'h10, 32'hFFFF_0123, 4'h3);
    table_shadow[4] = 13'h0123;
    rd_check(TABLE + 12'h10, 32'h0123, "PSTRB 0011 writes the word");
    table_check_port(bank_active, zeros, "active untouched before the commit");

    // Commit while idle, then the refresh holds table writes
    sync.collecting = 1'b0;
    wr(CMD, 32'h1);
    wait_land(cycles);
    model_land();
    apb(1'b1, TABLE + 12'h20, 32'h0AAA, 4'hF, rdata, err, waits);
    table_shadow[8] = 13'h0AAA;
    if (waits < REFRESH_CYCLES - 10 || waits > REFRESH_CYCLES + 4) begin
      fail($sformatf("table write during the refresh waited %0d cycles", waits));
    end
    table_check_port(bank_active, table_active, "active bank after landing");
    table_check_port(bank_retiring, zeros, "retiring bank");
    table_check_shadow("new shadow is a copy plus the write");

    // Register accesses do not wait during a refresh
    table_write_all();
    wr(CMD, 32'h1);
    wait_land(cycles);
    model_land();
    apb(1'b0, IF_WORD, '0, '0, rdata, err, waits);
    if (waits != 0) begin
      fail("register read waited during a refresh");
    end
    apb(1'b0, TABLE + 12'h100, '0, '0, rdata, err, waits);
    check32("table read after refresh", rdata, 32'(table_active[64]));

    // Table access in the landing cycle waits for the refresh
    table_write_all();
    sync.collecting = 1'b1;
    wr(CMD, 32'h1);
    psel          = 1'b1;
    penable       = 1'b0;
    pwrite        = 1'b1;
    paddr         = TABLE + 12'h004;
    pwdata        = 32'h0555;
    pstrb         = 4'hF;
    sync.boundary = 1'b1;
    tick();
    sync.boundary = 1'b0;
    penable       = 1'b1;
    model_land();
    waits = 0;
    while (!pready) begin
      tick();
      waits++;
    end
    tick();
    psel            = 1'b0;
    penable         = 1'b0;
    table_shadow[1] = 13'h0555;
    if (waits < REFRESH_CYCLES) begin
      fail($sformatf("table write in the landing cycle waited only %0d cycles", waits));
    end
    table_check_port(bank_active, table_active, "landing-cycle write not landed");
    table_check_shadow("landing-cycle write kept in the new shadow");

    // Three landings rotate through every bank
    for (int k = 0; k < 3; k++) begin
      table_write_all();
      pulse_boundary_after_request();
      model_land();
      wait_tables_idle();
      table_check_port(bank_active, table_active, $sformatf("rotation %0d", k));
    end
    sync.collecting = 1'b0;

    // Pilot reads of the active bank meet table writes and reads of the
    // shadow bank at every phase of the read-modify-write
    for (int stride = 2; stride <= 5; stride++) begin
      fork
        pilot_sweep(bank_active, stride, table_active, $sformatf("pilot reads, stride %0d", stride));
        begin
          for (int k = 0; k < 60; k++) begin
            int          i = $urandom % TABLE_WORDS;
            logic [12:0] word = 13'($urandom);
            if (($urandom % 3) == 0) begin
              rd_check(TABLE + 12'(4 * i), 32'(table_shadow[i]), "table read among pilot reads");
            end else begin
              wr(TABLE + 12'(4 * i), {19'($urandom), word});
              table_shadow[i] = word;
            end
          end
        end
      join
    end

    // A commit requested right after a table write waits for the write, so
    // the write lands with it
    wait_tables_idle();
    wr(CMD, 32'h2);
    wr(TABLE + 12'h0C8, 32'h0F0F);
    table_shadow[50] = 13'h0F0F;
    wr(CMD, 32'h1);
    wait_land(cycles, 10);
    if (!cfg.land) begin
      fail("commit after a table write did not land");
    end
    model_land();
    wait_tables_idle();
    table_check_port(bank_active, table_active, "table write just before a commit");

    // Pilot reads of the retiring and the new active bank during a refresh
    table_write_all();
    sync.collecting = 1'b1;
    pulse_boundary_after_request();
    if (!cfg.land) begin
      fail("no landing for the refresh under pilot reads");
    end
    sync.collecting = 1'b0;
    model_land();
    pilot_sweep(bank_retiring, 2, table_retiring, "retiring bank during the refresh");
    table_check_port(bank_active, table_active, "new active bank during the refresh");
    rd(CFG_STATUS, rdata);
    if (!rdata[17]) begin
      fail("refresh ended before the pilot reads, the test needs a longer refresh");
    end
    wait_tables_idle();
    table_check_shadow("refresh copy under pilot reads");
    table_check_port(bank_retiring, table_retiring, "retiring bank after the refresh");

    // A table write starting in the cycle of a pilot read completes at once,
    // and a table read waits until a burst of pilot reads has ended
    wait_tables_idle();
    fork
      table_check_port(bank_active, table_active, "burst of pilot reads");
      begin
        wr(TABLE + 12'h44, 32'h1357);
        table_shadow[17] = 13'h1357;
        apb(1'b0, TABLE + 12'h44, '0, '0, rdata, err, waits);
        check32("table read after a burst of pilot reads", rdata, 32'h1357);
        if (waits < TABLE_WORDS - 10) begin
          fail($sformatf("table read in a burst of pilot reads waited only %0d cycles", waits));
        end
      end
    join
    table_check_shadow("shadow after the pilot reads");
    table_check_port(bank_active, table_active, "active bank after the pilot reads");
    table_check_port(bank_retiring, table_retiring, "retiring bank after the pilot reads");
  endtask

  // One pilot read every stride cycles (2 or more), each word checked when
  // it arrives two cycles after its request
  task automatic pilot_sweep(int bank, int stride, logic [12:0] exp[TABLE_WORDS], string what);
    for (int i = 0; i < TABLE_WORDS; i++) begin
      cfg.tbl_rd   = 1'b1;
      cfg.tbl_bank = BANK_W'(bank);
      cfg.tbl_addr = CP_ADDR_W'(i);
      tick();
      cfg.tbl_rd = 1'b0;
      tick();
      if (cfg.tbl_data !== exp[i]) begin
        fail($sformatf(
             "%s: bank %0d word %0d got 0x%04h expected 0x%04h", what, bank, i, cfg.tbl_data, exp[i]));
      end
      if (stride > 2) begin
        tick(stride - 2);
      end
    end
  endtask

  task automatic pulse_boundary_after_request();
    wr(CMD, 32'h1);
    tick(4);
    pulse_boundary();
  endtask

  // ---------------------------------------------------------------------------
  // Test: reset and soft restart
  // ---------------------------------------------------------------------------
  // Windows in flight at a soft restart, counted by the rule of registers.rst
  task automatic pulse_stat(bit window, bit pass);
    stat.ev_window = window;
    stat.ev_pass   = pass;
    tick();
    stat.ev_window = 1'b0;
    stat.ev_pass   = 1'b0;
  endtask

  task automatic restart_flight(bit pass_in_restart, bit window_after, bit window_late,
                                int exp_flushed, string what);
    logic [31:0] flushed;
    logic [31:0] raw;
    rd(CNT_WINDOWS + 12'(4 * 4), flushed);
    wr(IRQ_RAW, 32'hFF);
    fork
      wr(CMD, 32'h2);
      begin
        do begin
          tick();
        end while (!cfg.restart);
        pulse_stat(1'b0, pass_in_restart);
        pulse_stat(window_after, 1'b0);
        pulse_stat(window_late, 1'b0);
      end
    join
    tick(3);
    rd_check(CNT_WINDOWS + 12'(4 * 4), flushed + 32'(exp_flushed), what);
    rd(IRQ_RAW, raw);
    if (raw[5] != (exp_flushed != 0)) begin
      fail($sformatf("%s: IRQ_RAW.DROP %0b", what, raw[5]));
    end
  endtask

  task automatic flight_restart_case();
    // Empty the count left by the random events
    while (flight > 0) begin
      pulse_stat(1'b0, 1'b1);
    end
    restart_flight(1'b0, 1'b0, 1'b0, 0, "restart with no window in flight");
    repeat (3) pulse_stat(1'b1, 1'b0);
    pulse_stat(1'b1, 1'b1);
    pulse_stat(1'b0, 1'b1);
    restart_flight(1'b0, 1'b0, 1'b0, 2, "restart with two windows in flight");
    pulse_stat(1'b1, 1'b0);
    restart_flight(1'b1, 1'b0, 1'b0, 1, "pass in the restart cycle");
    pulse_stat(1'b1, 1'b0);
    restart_flight(1'b0, 1'b1, 1'b0, 2, "boundary in the cycle after the restart");
    restart_flight(1'b0, 1'b0, 1'b1, 0, "boundary two cycles after the restart");
    pulse_stat(1'b0, 1'b1);
    restart_flight(1'b0, 1'b0, 1'b0, 0, "pass of the window left in flight");
  endtask

  task automatic test_reset();
    logic [31:0] rdata;
    bit          err;
    int          waits;
    int          cycles;
    int          restarts;

    // Soft restart alone keeps every register and the counters
    wait_tables_idle();
    random_config();
    commit_at_boundary("before restart");
    wait_tables_idle();
    random_config();
    events_on = 1'b1;
    tick(50);
    stop_events();
    restarts = 0;
    fork
      begin
        wr(CMD, 32'h2);
      end
      begin
        repeat (6) begin
          @(posedge clk);
          #1;
          restarts += int'(cfg.restart);
        end
      end
    join
    if (restarts != 1) begin
      fail($sformatf("soft restart pulsed %0d cycles", restarts));
    end
    check_shadow_readback("after restart");
    check_active("after restart");
    for (int c = 0; c < 6; c++) begin
      check_counter(c, expected_count[c], "counter kept by restart");
    end
    check_counter(CNT_COMMITS, commits, "commits kept by restart");
    flight_restart_case();

    // Soft restart while a commit is pending: the commit stays pending and
    // lands once the window generator stops collecting
    sync.collecting = 1'b1;
    wr(CMD, 32'h1);
    wr(CMD, 32'h2);
    tick(3);
    rd(CFG_STATUS, rdata);
    if (!rdata[16]) begin
      fail("restart cancelled the pending commit");
    end
    check_active("pending across restart");
    sync.collecting = 1'b0;
    wait_land(cycles, 5);
    if (!cfg.land) begin
      fail("pending commit did not land after the restart");
    end
    model_land();
    check_active("landed after restart");
    wait_tables_idle();

    // Restart and commit in one write
    random_config();
    wr(CMD, 32'h3);
    wait_land(cycles, 5);
    model_land();
    check_active("restart and commit together");
    wait_tables_idle();

    // Reset in the middle of an access
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = IF_WORD;
    pwdata  = 32'h1234_5678;
    pstrb   = 4'hF;
    rst_n   = 1'b0;
    tick();
    penable = 1'b1;
    tick(3);
    rst_n = 1'b1;
    model_reset();
    landed = model;
    waits  = 0;
    while (!pready) begin
      tick();
      waits++;
    end
    if (waits != 1) begin
      fail($sformatf("access held across reset completed after %0d cycles", waits));
    end
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    model_write(IF_WORD, 32'h1234_5678, 4'hF);
    check_active("reset values after reset in mid-access");
    rd_check(IF_WORD, 32'h1234_5678, "access held across reset");
    mwr(IF_WORD, 32'h3000_0000);

    // Reset in mid-access, the master giving up, then a commit and a
    // register access in the first cycle after reset
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = TABLE;
    rst_n   = 1'b0;
    tick();
    psel = 1'b0;
    tick(2);
    rst_n = 1'b1;
    model_reset();
    landed = model;
    mwr(IF_WORD, 32'h2000_0000);
    wr(CMD, 32'h1);
    wait_land(cycles, 1000);
    if (cycles < CLEAR_CYCLES - 10) begin
      fail($sformatf("commit after reset landed during the clear (%0d cycles)", cycles));
    end
    model_land();
    check_active("commit in the first cycles after reset");

    // Table access in the first cycle after reset waits for the clear
    apply_reset(2);
    model_reset();
    landed = model;
    apb(1'b1, TABLE + 12'h8, 32'h1ABC, 4'hF, rdata, err, waits);
    if (waits < CLEAR_CYCLES - 4) begin
      fail($sformatf("table write after reset waited only %0d cycles", waits));
    end
    table_shadow[2] = 13'h1ABC;
    rd_check(TABLE + 12'h8, 32'h1ABC, "table write after reset");

    // Register read in the first cycle after reset
    apply_reset(1);
    apb(1'b0, PILOT, '0, '0, rdata, err, waits);
    if (waits != 0 || err) begin
      fail("register read in the first cycle after reset");
    end
    check32("PILOT after reset", rdata, 32'h0555_030C);

    // A transfer whose access phase falls in the cycle rst_n is asserted
    // completes there, and the reset then discards its write
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = IF_WORD;
    pwdata  = 32'h0BAD_F00D;
    pstrb   = 4'hF;
    tick();
    penable = 1'b1;
    rst_n   = 1'b0;
    if (!pready || pslverr) begin
      fail("transfer in the cycle rst_n is asserted did not complete");
    end
    tick();
    if (pready) begin
      fail("PREADY high in the second reset cycle");
    end
    psel    = 1'b0;
    penable = 1'b0;
    tick(2);
    rst_n = 1'b1;
    rd_check(IF_WORD, 32'h3000_0000, "write completed as reset was asserted");
    model_reset();
    landed = model;
    check_active("after the last reset");

    // Soft restart as the units report it: jcs_loop shows SEARCH one cycle
    // after the pulse and jcs_acq clears the pair one cycle later
    stat.state         = ST_LOCKED;
    stat.pair_valid    = 1'b1;
    stat.mode          = MODE_3;
    stat.guard         = GUARD_1_32;
    stat.lock_timing   = 1'b1;
    stat.lock_carrier  = 1'b1;
    stat.lock_pattern  = 1'b1;
    stat.branch_active = 2'b01;
    rd_check(SYNC_STATUS, 32'h0001_71E4, "locked before the soft restart");
    fork
      wr(CMD, 32'h2);
      begin
        do begin
          tick();
        end while (!cfg.restart);
        tick();
        stat.state        = ST_SEARCH;
        stat.lock_timing  = 1'b0;
        stat.lock_carrier = 1'b0;
        stat.lock_pattern = 1'b0;
        tick();
        stat.pair_valid = 1'b0;
        stat.mode       = MODE_1;
        stat.guard      = GUARD_1_4;
      end
    join_any
    rd_check(SYNC_STATUS, 32'h0001_0000, "first read after a soft restart");
    rd_check(SYNC_STATUS, 32'h0001_0000, "second read after a soft restart");
    idle_inputs();
  endtask

  // ---------------------------------------------------------------------------
  // Test: random traffic against a cycle model of the sequencer
  // ---------------------------------------------------------------------------
  // The monitor applies every decoded write to the model, predicts each
  // decision cycle from the sequencer rules, and checks cfg.cfg and the active
  // pilot bank in the cycle of every cfg.land.
  bit monitor_on = 1'b0;
  bit xfer_active = 1'b0;
  bit expect_land = 1'b0;
  bit m_pending = 1'b0;
  int m_busy = 0;
  int m_drain = 0;
  int m_retire = 0;
  int decisions = 0;

  always @(posedge clk) begin
    logic [31:0] start   [logic [11:0]];
    logic [ 5:0] reasons;
    bit          decode;
    bit          request;
    bit          decide;
    bit          valid;
    int          drain_next;
    if (monitor_on) begin
      start   = model;
      decode  = psel && !xfer_active;
      request = decode && pwrite && (paddr == CMD) && pstrb[0] && pwdata[0];

      // Landing of the previous cycle
      if (cfg.land != expect_land) begin
        fail($sformatf("cfg.land %0d, model expected %0d", cfg.land, expect_land));
      end
      if (cfg.land) begin
        check_active("random landing");
      end

      // Decision of this cycle
      decide = m_pending && (m_busy == 0) &&
               (sync.boundary || (!sync.collecting && (m_retire == 0)));
      valid = model_valid(start, reasons);
      if (decide != (u_dut.land || u_dut.refuse)) begin
        fail($sformatf(
             "decision %0d, model expected %0d (busy %0d, retiring bank drain %0d)",
             u_dut.land || u_dut.refuse,
             decide,
             m_busy,
             m_retire
             ));
      end
      expect_land = decide && valid;
      if (decide) begin
        decisions++;
        if (valid) begin
          int old_active;
          old_active    = bank_active;
          landed        = start;
          generation    = (generation + 1) % 256;
          bank_active   = bank_shadow;
          bank_shadow   = bank_retiring;
          bank_retiring = old_active;
          commits++;
        end else begin
          refused++;
        end
      end

      // Sequencer state
      m_pending = request || (m_pending && !decide);
      m_busy = (decide && valid) ? REFRESH_CYCLES : ((m_busy > 0) ? m_busy - 1 : 0);
      drain_next = sync.boundary ? DRAIN_CYCLES - 1 : ((m_drain > 0) ? m_drain - 1 : 0);
      m_retire = cfg.restart ? 0 : ((decide && valid) ? drain_next :
                                    ((m_retire > 0) ? m_retire - 1 : 0));
      m_drain = cfg.restart ? 0 : drain_next;

      // Write decoded in this cycle
      if (decode && pwrite) begin
        model_write(paddr, pwdata, pstrb);
      end
      if (decode) begin
        xfer_active = 1'b1;
      end else if (!psel || (penable && pready)) begin
        xfer_active = 1'b0;
      end
    end
  end

  bit traffic_on = 1'b0;

  task automatic random_sync();
    while (traffic_on) begin
      int length = 200 + $urandom % 3000;
      sync.collecting = 1'b1;
      while (length > 0 && traffic_on) begin
        int gap = 60 + $urandom % 700;
        tick(gap);
        length -= gap;
        pulse_boundary();
      end
      sync.collecting = 1'b0;
      tick(100 + $urandom % 2000);
    end
  endtask

  function automatic logic [31:0] random_pilot();
    int shift = 3 + $urandom % 5;
    int p = 1 + $urandom % 4;
    if (($urandom % 20) == 0 || shift * p > 31) begin
      return {4'h0, 12'($urandom), 4'h0, 4'($urandom), 3'b0, 5'($urandom)};
    end
    return {4'h0, 12'($urandom), 4'h0, 4'(shift), 3'b0, 5'(shift * p)};
  endfunction

  task automatic random_op();
    int          choice = $urandom % 100;
    logic [31:0] data;
    if (choice < 15) begin
      wr(CMD, 32'h1);
    end else if (choice < 17) begin
      wr(CMD, 32'h2 | 32'($urandom % 2));
    end else if (choice < 27) begin
      wr(PILOT, random_pilot(), (($urandom % 8) == 0) ? 4'($urandom) : 4'hF);
    end else if (choice < 32) begin
      wr(CP_LEN_M1 + 12'(4 * ($urandom % 3)), ($urandom % 20 == 0) ? $urandom : $urandom % 65);
    end else if (choice < 40) begin
      rd(CFG_STATUS, data);
    end else begin
      int i;
      do begin
        i = $urandom % regs.size();
      end while (regs[i].kind != K_RW || regs[i].addr == IRQ_ENABLE || regs[i].addr == PILOT || regs
                 [i].addr == CP_LEN_M1 || regs[i].addr == CP_LEN_M2 || regs[i].addr == CP_LEN_M3);
      data = $urandom;
      if (regs[i].addr == DELAY && ($urandom % 20) != 0) begin
        data = random_delay();
      end
      if (regs[i].addr == CTRL) begin
        data[9:8] = 2'($urandom % 3);
      end
      wr(regs[i].addr, data, 4'($urandom));
    end
    tick($urandom % 6);
  endtask

  task automatic test_random();
    logic [31:0] data;
    wait_tables_idle();
    foreach (expected_count[c]) begin
      expected_count[c] = 0;
    end
    monitor_on = 1'b1;
    traffic_on = 1'b1;
    events_on  = 1'b1;
    fork
      random_sync();
      begin
        repeat (8000) begin
          random_op();
        end
        traffic_on = 1'b0;
      end
    join
    stop_events();

    // Drain what is pending, then compare everything
    sync.collecting = 1'b0;
    wr(CMD, 32'h2);
    tick(500);
    while (m_pending || m_busy != 0) begin
      tick();
    end
    tick(2);
    monitor_on = 1'b0;
    $display("random: %0d decisions, %0d landed, %0d refused", decisions, commits, refused);
    if (commits < 20 || refused < 2) begin
      fail("random traffic reached too few landings or refusals");
    end
    check_active("end of random traffic");
    check_shadow_readback("end of random traffic");
    check_counter(CNT_COMMITS, commits, "commits");
    check_counter(CNT_REFUSED, refused, "refused");
    for (int c = 0; c < 6; c++) begin
      check_counter(c, expected_count[c], $sformatf("counter %0d", c));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("test=%s", test)) begin
      test = "regs";
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    build_map();
    idle_inputs();
    model_reset();
    landed  = model;

    // Random levels on the APB inputs during reset
    rst_n   = 1'b0;
    psel    = 1'($urandom);
    penable = 1'($urandom);
    pwrite  = 1'($urandom);
    paddr   = 12'($urandom);
    pwdata  = $urandom;
    pstrb   = 4'($urandom);
    #1;
    tick(4);
    psel    = 1'b0;
    penable = 1'b0;
    rst_n   = 1'b1;
    tick();
    check_active("reset");

    unique case (test)
      "regs":   test_regs();
      "commit": test_commit();
      "events": test_events();
      "tables": test_tables();
      "reset":  test_reset();
      "random": test_random();
      default:  fail({"unknown test ", test});
    endcase

    tick(5);
    if (errors == 0) begin
      $display("TEST PASSED: csr_%s", test);
    end else begin
      $display("TEST FAILED: csr_%s, %0d errors", test, errors);
    end
    $finish;
  end

endmodule
