// =============================================================================
// jcs_csr.sv : APB4 registers, shadow configuration and status
// =============================================================================
module jcs_csr
  import jcs_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic           [  PADDR_W-1:0] paddr,
    input  logic           [  PDATA_W-1:0] pwdata,
    input  logic           [PDATA_W/8-1:0] pstrb,
    output logic           [  PDATA_W-1:0] prdata,
    output logic                           pready,
    output logic                           pslverr,
    output logic                           irq,
           jcs_cfg_if.csr                  cfg,
           jcs_sync_if.dst                 sync,
           jcs_stat_if.csr                 stat
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [PADDR_W-1:0] A_CTRL = 12'h000;
  localparam logic [PADDR_W-1:0] A_CMD = 12'h004;
  localparam logic [PADDR_W-1:0] A_IF_WORD = 12'h010;
  localparam logic [PADDR_W-1:0] A_PILOT = 12'h040;
  localparam logic [PADDR_W-1:0] A_LFSR_POLY = 12'h044;
  localparam logic [PADDR_W-1:0] A_CP_LEN_M1 = 12'h048;
  localparam logic [PADDR_W-1:0] A_CP_LEN_M2 = 12'h04C;
  localparam logic [PADDR_W-1:0] A_CP_LEN_M3 = 12'h050;
  localparam logic [PADDR_W-1:0] A_SEED_BASE = 12'h400;
  localparam logic [PADDR_W-1:0] A_GAIN_ACQ_T = 12'h100;
  localparam logic [PADDR_W-1:0] A_GAIN_ACQ_C = 12'h104;
  localparam logic [PADDR_W-1:0] A_GAIN_ACQ_R = 12'h108;
  localparam logic [PADDR_W-1:0] A_GAIN_TRK_T = 12'h110;
  localparam logic [PADDR_W-1:0] A_GAIN_TRK_C = 12'h114;
  localparam logic [PADDR_W-1:0] A_GAIN_TRK_R = 12'h118;
  localparam logic [PADDR_W-1:0] A_DELAY = 12'h120;
  localparam logic [PADDR_W-1:0] A_LOCK_ERR = 12'h130;
  localparam logic [PADDR_W-1:0] A_LOCK_PATTERN = 12'h134;
  localparam logic [PADDR_W-1:0] A_ACQ = 12'h140;
  localparam logic [PADDR_W-1:0] A_GUARD_CENTER = 12'h144;
  localparam logic [PADDR_W-1:0] A_BRANCH_LOSS = 12'h148;
  localparam logic [PADDR_W-1:0] A_COHERENCE = 12'h14C;
  localparam logic [PADDR_W-1:0] A_CSI_SCALE = 12'h150;
  localparam logic [PADDR_W-1:0] A_SYNC_STATUS = 12'h200;
  localparam logic [PADDR_W-1:0] A_CARRIER_OFFSET = 12'h204;
  localparam logic [PADDR_W-1:0] A_TIMING_RATE = 12'h208;
  localparam logic [PADDR_W-1:0] A_WINDOW_OFFSET = 12'h20C;
  localparam logic [PADDR_W-1:0] A_GUARD_OFFSET = 12'h210;
  localparam logic [PADDR_W-1:0] A_CFG_STATUS = 12'h214;
  localparam logic [PADDR_W-1:0] A_COMMIT_ERROR = 12'h218;
  localparam logic [PADDR_W-1:0] A_COUNTER_BASE = 12'h300;
  localparam logic [PADDR_W-1:0] A_IRQ_RAW = 12'h380;
  localparam logic [PADDR_W-1:0] A_IRQ_ENABLE = 12'h384;
  localparam logic [PADDR_W-1:0] A_IRQ_STATUS = 12'h388;
  localparam logic [PADDR_W-1:0] A_TABLE_BASE = 12'h800;

  localparam int COUNTERS = 8;
  localparam int COUNT_W = 32;
  localparam int IRQ_W = 8;
  localparam int ERROR_W = 6;
  localparam int STRB_W = PDATA_W / 8;

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam gains_t GAIN_ACQ_RESET = '{
      t_kp: 16'h3000,
      t_kd: 16'h2000,
      c_kp: 16'h0400,
      c_ki: 16'h1000,
      r_k: 16'h2000
  };

  localparam gains_t GAIN_TRK_RESET = '{
      t_kp: 16'h2000,
      t_kd: 16'h1000,
      c_kp: 16'h0200,
      c_ki: 16'h0C00,
      r_k: 16'h0400
  };

  localparam jcs_cfg_t CFG_RESET = '{
      enable: 1'b0,
      branch_en: '1,
      gain_force: GAIN_AUTO,
      if_word: 32'h3000_0000,
      gain_acq: GAIN_ACQ_RESET,
      gain_trk: GAIN_TRK_RESET,
      delay: {12{2'd2}},
      lock: '{
          terr_thr: 16'h2000,
          cerr_thr: 16'h2000,
          energy_thr: 16'h1400,
          lock_count: 4'd2,
          loss_count: 4'd8
      },
      acq: '{threshold: 8'h80, confirm: 4'd3, average: 4'd1},
      gc_threshold: 8'h10,
      coh_threshold: 8'h40,
      csi_scale: 16'h0100,
      loss_strobes: 8'h04,
      generation: '0,
      bank: '0
  };

  localparam pilot_cfg_t PILOT_RESET = '{
      spacing: SPACING_W'(12),
      shift: PSHIFT_W'(3),
      poly: '0,
      seeds: '0,
      boost: BOOST_W'(1365),
      cp_len: '0
  };

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    APB_IDLE,
    APB_WAIT,
    APB_TABLE_READ,
    APB_DONE
  } apb_state_e;

  apb_state_e                              apb_state;
  apb_state_e                              apb_next;
  logic       [  PDATA_W-1:0]              prdata_next;
  logic                                    pslverr_next;

  logic                                    decode;
  logic                                    table_hit;
  logic                                    seed_hit;
  logic                                    counter_hit;
  logic       [          3:0]              seed_index;
  logic       [          1:0]              seed_mode;
  logic       [          2:0]              counter_index;
  logic                                    reg_mapped;
  logic                                    reg_read_only;
  logic                                    reg_error;
  logic                                    reg_write;
  logic       [  PDATA_W-1:0]              read_view;
  logic       [  PDATA_W-1:0]              lane_mask;
  logic       [  PDATA_W-1:0]              merged;

  jcs_cfg_t                                shadow;
  jcs_cfg_t                                shadow_next;
  jcs_cfg_t                                active;
  pilot_cfg_t [NUM_BANKS-1:0]              pilot_bank;
  pilot_cfg_t                              pilot_shadow;
  pilot_cfg_t                              pilot_next;
  logic                                    land_q;
  logic                                    restart_q;
  logic                                    restart_settle;

  logic                                    commit_request;
  logic                                    restart_request;
  logic                                    land;
  logic                                    refuse;
  logic                                    pending;
  logic       [  ERROR_W-1:0]              commit_error;
  logic       [   BANK_W-1:0]              bank_shadow;
  logic       [   BANK_W-1:0]              bank_retiring;

  logic                                    table_busy;
  logic                                    access_done;
  logic                                    access_req;
  logic                                    access_grant;
  logic       [    CAR_W-1:0]              access_rdata;

  logic       [ COUNTERS-1:0][COUNT_W-1:0] counters;
  logic       [    IRQ_W-1:0]              irq_raw;
  logic       [    IRQ_W-1:0]              irq_enable;
  logic       [    IRQ_W-1:0]              raw_clear;
  logic                                    enable_write;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  assign decode = (apb_state == APB_IDLE) && psel;
  assign table_hit     = paddr[PADDR_W-1] && (paddr[1:0] == 2'b00) &&
                         (paddr[PADDR_W-2:2] < (PADDR_W - 3)'(CP_BANK_WORDS));
  assign seed_hit      = (paddr[PADDR_W-1:8] == A_SEED_BASE[PADDR_W-1:8]) && (paddr[1:0] == 2'b00) &&
                         (paddr[7:6] != 2'd3) && (paddr[5:2] < 4'(NUM_SEGMENTS));
  assign seed_mode = paddr[7:6];
  assign seed_index = paddr[5:2];
  assign counter_hit = (paddr[PADDR_W-1:5] == A_COUNTER_BASE[PADDR_W-1:5]) && (paddr[1:0] == 2'b00);
  assign counter_index = paddr[4:2];

  always_comb begin
    pilot_shadow = pilot_bank[0];
    for (int b = 1; b < NUM_BANKS; b++) begin
      if (bank_shadow == BANK_W'(b)) begin
        pilot_shadow = pilot_bank[b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read views
  // ---------------------------------------------------------------------------
  always_comb begin
    read_view     = '0;
    reg_mapped    = 1'b1;
    reg_read_only = 1'b0;
    unique case (paddr)
      A_CTRL: begin
        read_view[0]   = shadow.enable;
        read_view[5:4] = shadow.branch_en;
        read_view[9:8] = shadow.gain_force;
      end
      A_CMD:          ;
      A_IF_WORD:      read_view = shadow.if_word;
      A_PILOT: begin
        read_view[4:0]   = pilot_shadow.spacing;
        read_view[11:8]  = pilot_shadow.shift;
        read_view[27:16] = pilot_shadow.boost;
      end
      A_LFSR_POLY:    read_view[LFSR_W-1:0] = pilot_shadow.poly;
      A_CP_LEN_M1:    read_view[CP_LEN_W-1:0] = pilot_shadow.cp_len[0];
      A_CP_LEN_M2:    read_view[CP_LEN_W-1:0] = pilot_shadow.cp_len[1];
      A_CP_LEN_M3:    read_view[CP_LEN_W-1:0] = pilot_shadow.cp_len[2];
      A_GAIN_ACQ_T:   read_view = {shadow.gain_acq.t_kd, shadow.gain_acq.t_kp};
      A_GAIN_ACQ_C:   read_view = {shadow.gain_acq.c_ki, shadow.gain_acq.c_kp};
      A_GAIN_ACQ_R:   read_view[15:0] = shadow.gain_acq.r_k;
      A_GAIN_TRK_T:   read_view = {shadow.gain_trk.t_kd, shadow.gain_trk.t_kp};
      A_GAIN_TRK_C:   read_view = {shadow.gain_trk.c_ki, shadow.gain_trk.c_kp};
      A_GAIN_TRK_R:   read_view[15:0] = shadow.gain_trk.r_k;
      A_DELAY:        read_view[23:0] = shadow.delay;
      A_LOCK_ERR:     read_view = {shadow.lock.cerr_thr, shadow.lock.terr_thr};
      A_LOCK_PATTERN: begin
        read_view[15:0]  = shadow.lock.energy_thr;
        read_view[19:16] = shadow.lock.lock_count;
        read_view[27:24] = shadow.lock.loss_count;
      end
      A_ACQ: begin
        read_view[7:0]   = shadow.acq.threshold;
        read_view[11:8]  = shadow.acq.confirm;
        read_view[15:12] = shadow.acq.average;
      end
      A_GUARD_CENTER: read_view[7:0] = shadow.gc_threshold;
      A_BRANCH_LOSS:  read_view[7:0] = shadow.loss_strobes;
      A_COHERENCE:    read_view[7:0] = shadow.coh_threshold;
      A_CSI_SCALE:    read_view[15:0] = shadow.csi_scale;

      // Status
      A_SYNC_STATUS: begin
        reg_read_only    = 1'b1;
        read_view[2:0]   = stat.state;
        read_view[5:4]   = stat.mode;
        read_view[7:6]   = stat.guard;
        read_view[8]     = stat.pair_valid;
        read_view[12]    = stat.lock_timing;
        read_view[13]    = stat.lock_carrier;
        read_view[14]    = stat.lock_pattern;
        read_view[17:16] = stat.branch_active;

        // jcs_acq clears the pair one cycle after jcs_loop enters SEARCH, so
        // the restarted values are read here in the cycle between.
        if (restart_settle) begin
          read_view[15:0] = '0;
        end
      end
      A_CARRIER_OFFSET: begin
        reg_read_only = 1'b1;
        read_view     = stat.carrier_offset;
      end
      A_TIMING_RATE: begin
        reg_read_only = 1'b1;
        read_view     = {{(PDATA_W - RATE_W) {stat.timing_rate[RATE_W-1]}}, stat.timing_rate};
      end
      A_WINDOW_OFFSET: begin
        reg_read_only        = 1'b1;
        read_view[ACC_W-1:0] = stat.window_offset;
      end
      A_GUARD_OFFSET: begin
        reg_read_only = 1'b1;
        read_view     = {{(PDATA_W - TERR_W) {stat.guard_offset[TERR_W-1]}}, stat.guard_offset};
      end
      A_CFG_STATUS: begin
        reg_read_only  = 1'b1;
        read_view[7:0] = active.generation;
        read_view[9:8] = active.bank;
        read_view[16]  = pending;
        read_view[17]  = table_busy;
      end
      A_COMMIT_ERROR: begin
        reg_read_only          = 1'b1;
        read_view[ERROR_W-1:0] = commit_error;
      end

      // Interrupts
      A_IRQ_RAW:    read_view[IRQ_W-1:0] = irq_raw;
      A_IRQ_ENABLE: read_view[IRQ_W-1:0] = irq_enable;
      A_IRQ_STATUS: begin
        reg_read_only        = 1'b1;
        read_view[IRQ_W-1:0] = irq_raw & irq_enable;
      end

      default: begin
        if (seed_hit) begin
          read_view[LFSR_W-1:0] = pilot_shadow.seeds[seed_mode][seed_index];
        end else if (counter_hit) begin
          reg_read_only = 1'b1;
          read_view     = counters[counter_index];
        end else begin
          reg_mapped = 1'b0;
        end
      end
    endcase
  end

  assign reg_error = !reg_mapped || (pwrite && reg_read_only);
  assign reg_write = decode && !table_hit && pwrite && !reg_error;

  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      lane_mask[lane*8+:8] = {8{pstrb[lane]}};
    end
  end

  assign merged = (read_view & ~lane_mask) | (pwdata & lane_mask);

  // ---------------------------------------------------------------------------
  // Shadow writes
  // ---------------------------------------------------------------------------
  always_comb begin
    shadow_next = shadow;
    pilot_next  = pilot_shadow;
    if (reg_write) begin
      unique case (paddr)
        A_CTRL: begin
          shadow_next.enable     = merged[0];
          shadow_next.branch_en  = merged[5:4];
          shadow_next.gain_force = gain_force_e'(merged[9:8]);
        end
        A_IF_WORD:      shadow_next.if_word = merged;
        A_PILOT: begin
          pilot_next.spacing = merged[4:0];
          pilot_next.shift   = merged[11:8];
          pilot_next.boost   = merged[27:16];
        end
        A_LFSR_POLY:    pilot_next.poly = merged[LFSR_W-1:0];
        A_CP_LEN_M1:    pilot_next.cp_len[0] = merged[CP_LEN_W-1:0];
        A_CP_LEN_M2:    pilot_next.cp_len[1] = merged[CP_LEN_W-1:0];
        A_CP_LEN_M3:    pilot_next.cp_len[2] = merged[CP_LEN_W-1:0];
        A_GAIN_ACQ_T: begin
          shadow_next.gain_acq.t_kp = merged[15:0];
          shadow_next.gain_acq.t_kd = merged[31:16];
        end
        A_GAIN_ACQ_C: begin
          shadow_next.gain_acq.c_kp = merged[15:0];
          shadow_next.gain_acq.c_ki = merged[31:16];
        end
        A_GAIN_ACQ_R:   shadow_next.gain_acq.r_k = merged[15:0];
        A_GAIN_TRK_T: begin
          shadow_next.gain_trk.t_kp = merged[15:0];
          shadow_next.gain_trk.t_kd = merged[31:16];
        end
        A_GAIN_TRK_C: begin
          shadow_next.gain_trk.c_kp = merged[15:0];
          shadow_next.gain_trk.c_ki = merged[31:16];
        end
        A_GAIN_TRK_R:   shadow_next.gain_trk.r_k = merged[15:0];
        A_DELAY:        shadow_next.delay = merged[23:0];
        A_LOCK_ERR: begin
          shadow_next.lock.terr_thr = merged[15:0];
          shadow_next.lock.cerr_thr = merged[31:16];
        end
        A_LOCK_PATTERN: begin
          shadow_next.lock.energy_thr = merged[15:0];
          shadow_next.lock.lock_count = merged[19:16];
          shadow_next.lock.loss_count = merged[27:24];
        end
        A_ACQ: begin
          shadow_next.acq.threshold = merged[7:0];
          shadow_next.acq.confirm   = merged[11:8];
          shadow_next.acq.average   = merged[15:12];
        end
        A_GUARD_CENTER: shadow_next.gc_threshold = merged[7:0];
        A_BRANCH_LOSS:  shadow_next.loss_strobes = merged[7:0];
        A_COHERENCE:    shadow_next.coh_threshold = merged[7:0];
        A_CSI_SCALE:    shadow_next.csi_scale = merged[15:0];
        default: begin
          if (seed_hit) begin
            pilot_next.seeds[seed_mode][seed_index] = merged[LFSR_W-1:0];
          end
        end
      endcase
    end
  end

  // Commands, W1C and enables
  assign commit_request = reg_write && (paddr == A_CMD) && pstrb[0] && pwdata[0];
  assign restart_request = reg_write && (paddr == A_CMD) && pstrb[0] && pwdata[1];
  assign raw_clear       = (reg_write && (paddr == A_IRQ_RAW)) ? (pwdata[IRQ_W-1:0] & {IRQ_W{pstrb[0]}}) : '0;
  assign enable_write = reg_write && (paddr == A_IRQ_ENABLE);

  // ---------------------------------------------------------------------------
  // Shadow and active configuration
  // ---------------------------------------------------------------------------
  // A write in the landing cycle goes to the new shadow only: the landing
  // takes the shadow as it was at the start of the cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= CFG_RESET;
      active <= CFG_RESET;
    end else begin
      shadow <= shadow_next;
      if (land) begin
        active            <= shadow;
        active.generation <= active.generation + 1'b1;
        active.bank       <= bank_shadow;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pilot_bank <= {NUM_BANKS{PILOT_RESET}};
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (BANK_W'(b) == (land ? bank_retiring : bank_shadow)) begin
          pilot_bank[b] <= pilot_next;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_q         <= 1'b0;
      restart_q      <= 1'b0;
      restart_settle <= 1'b0;
    end else begin
      land_q         <= land;
      restart_q      <= restart_request;
      restart_settle <= restart_q;
    end
  end

  assign cfg.cfg     = active;
  assign cfg.pilot   = pilot_bank;
  assign cfg.land    = land_q;
  assign cfg.restart = restart_q;

  // ---------------------------------------------------------------------------
  // Sequencer, tables, events
  // ---------------------------------------------------------------------------
  jcs_csr_seq u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (commit_request),
      .restart       (restart_q),
      .boundary      (sync.boundary),
      .collecting    (sync.collecting),
      .table_busy    (table_busy),
      .spacing_shadow(pilot_shadow.spacing),
      .shift_shadow  (pilot_shadow.shift),
      .cp_len_shadow (pilot_shadow.cp_len),
      .delay_shadow  (shadow.delay),
      .bank_active   (active.bank),
      .land          (land),
      .refuse        (refuse),
      .pending       (pending),
      .error         (commit_error),
      .bank_shadow   (bank_shadow),
      .bank_retiring (bank_retiring)
  );

  assign access_req = psel && (((apb_state == APB_IDLE) && table_hit) || (apb_state == APB_WAIT));

  jcs_csr_tables u_tables (
      .clk         (clk),
      .rst_n       (rst_n),
      .land        (land),
      .bank_active (active.bank),
      .bank_shadow (bank_shadow),
      .busy        (table_busy),
      .access_req  (access_req),
      .access_write(pwrite),
      .access_full (pstrb[1:0] == 2'b11),
      .access_addr (paddr[CP_ADDR_W+1:2] - A_TABLE_BASE[CP_ADDR_W+1:2]),
      .access_wdata(pwdata[CAR_W-1:0]),
      .access_grant(access_grant),
      .access_done (access_done),
      .access_rdata(access_rdata),
      .tbl_rd      (cfg.tbl_rd),
      .tbl_bank    (cfg.tbl_bank),
      .tbl_addr    (cfg.tbl_addr),
      .tbl_data    (cfg.tbl_data)
  );

  jcs_csr_events u_events (
      .clk         (clk),
      .rst_n       (rst_n),
      .stat        (stat),
      .restart     (restart_q),
      .land        (land),
      .refuse      (refuse),
      .raw_clear   (raw_clear),
      .enable_write(enable_write),
      .enable_wdata(merged[IRQ_W-1:0]),
      .counters    (counters),
      .irq_raw     (irq_raw),
      .irq_enable  (irq_enable),
      .irq         (irq)
  );

  // ---------------------------------------------------------------------------
  // APB transfer
  // ---------------------------------------------------------------------------
  // Every transfer is decoded, written and read in its first cycle, so PREADY
  // is high in the first access cycle. Table reads add two wait states, and a
  // table access waits while the table RAM is cleared, refreshed or written.
  always_comb begin
    apb_next     = apb_state;
    prdata_next  = prdata;
    pslverr_next = 1'b0;
    unique case (apb_state)
      APB_IDLE: begin
        if (psel) begin
          if (!table_hit) begin
            apb_next     = APB_DONE;
            prdata_next  = (pwrite || reg_error) ? '0 : read_view;
            pslverr_next = reg_error;
          end else if (access_grant) begin
            apb_next    = pwrite ? APB_DONE : APB_TABLE_READ;
            prdata_next = '0;
          end else begin
            apb_next = APB_WAIT;
          end
        end
      end
      APB_WAIT: begin
        if (!psel) begin
          apb_next = APB_IDLE;
        end else if (access_grant) begin
          apb_next    = pwrite ? APB_DONE : APB_TABLE_READ;
          prdata_next = '0;
        end
      end
      APB_TABLE_READ: begin
        if (access_done) begin
          apb_next    = APB_DONE;
          prdata_next = PDATA_W'(access_rdata);
        end
      end
      default: apb_next = APB_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_state <= APB_IDLE;
      pready    <= 1'b0;
      prdata    <= '0;
      pslverr   <= 1'b0;
    end else begin
      apb_state <= apb_next;
      pready    <= (apb_next == APB_DONE);
      prdata    <= prdata_next;
      pslverr   <= pslverr_next;
    end
  end

endmodule
