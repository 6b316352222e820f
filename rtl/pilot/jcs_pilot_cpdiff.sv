// =============================================================================
// jcs_pilot_cpdiff.sv : continual-pilot phase change between symbols
// =============================================================================
module jcs_pilot_cpdiff
  import jcs_pkg::*;
  import jcs_pilot_pkg::*;
#(
    parameter  int BRANCHES = 1,
    parameter  int LEAD     = 9,                  // early to late stage minus the read latency
    localparam int SUM_W    = ANG_W + ORD_W + 2,
    localparam int CNT_W    = ORD_W + 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  sym_t                    sym,
    input  logic                    early_valid,
    input  car_rec_t                early_rec,
    input  logic                    late_valid,
    input  car_rec_t                late_rec,
    input  logic        [ANG_W-1:0] late_angle,
    input  logic        [  Z_W-1:0] late_theta,
    output logic                    done,
    output logic                    ok,
    output logic signed [SUM_W-1:0] sum        [MAX_BRANCHES],
    output logic        [CNT_W-1:0] count      [MAX_BRANCHES],
    output logic signed [COH_W-1:0] cos_sum    [MAX_BRANCHES],
    output logic signed [COH_W-1:0] sin_sum    [MAX_BRANCHES],
    output logic        [COH_W+5:0] power_sum  [MAX_BRANCHES]
);

  localparam int WORD_W = 2 * ANG_W;
  localparam int DEPTH = 1 << ORD_W;

  // ---------------------------------------------------------------------------
  // Read request ahead of the CORDIC output
  // ---------------------------------------------------------------------------
  logic             req_valid;
  logic [ORD_W+1:0] req_data;
  logic             req_read;
  logic             req_sos;
  logic [ORD_W-1:0] req_addr;

  jcs_pilot_delay #(
      .WIDTH(ORD_W + 2),
      .DEPTH(LEAD)
  ) u_lead (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (early_valid),
      .in_data  ({early_rec.sos, early_rec.cp && early_rec.first, early_rec.cp_ord}),
      .out_valid(req_valid),
      .out_data (req_data)
  );

  assign req_sos  = req_valid && req_data[ORD_W+1];
  assign req_read = req_valid && req_data[ORD_W];
  assign req_addr = req_data[ORD_W-1:0];

  // ---------------------------------------------------------------------------
  // Continuity with the previous symbol
  // ---------------------------------------------------------------------------
  logic               write_sel;
  logic               have_prev;
  logic               continuous;
  logic  [ SYM_W-1:0] prev_symbol;
  logic  [BANK_W-1:0] prev_bank;
  mode_e              prev_mode;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_sel  <= 1'b0;
      have_prev  <= 1'b0;
      continuous <= 1'b0;
    end else if (req_sos) begin
      write_sel <= !write_sel;
      have_prev <= 1'b1;
      continuous <= have_prev && (sym.desc.symbol == prev_symbol + 1'b1) &&
                    (sym.desc.bank == prev_bank) && (sym.desc.mode == prev_mode) &&
                    (sym.desc.disc == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (req_sos) begin
      prev_symbol <= sym.desc.symbol;
      prev_bank   <= sym.desc.bank;
      prev_mode   <= sym.desc.mode;
    end
  end

  // ---------------------------------------------------------------------------
  // Angle stores, written and read in alternate symbols
  // ---------------------------------------------------------------------------
  logic [       ANG_W-1:0] late_rotated;
  logic [         Z_W-1:0] theta_round;
  logic [       ANG_W-1:0] hold_angle   [2];
  logic [      WORD_W-1:0] write_word;
  logic                    write_en;
  logic                    pending;
  logic [       ORD_W-1:0] pending_ord;
  logic [       ORD_W-1:0] write_addr;
  logic [      WORD_W-1:0] write_hold;
  logic                    final_write;
  logic [MAX_BRANCHES-1:0] seen;
  logic [MAX_BRANCHES-1:0] prev_seen;
  logic [      WORD_W-1:0] ram_rdata    [2];
  logic [      WORD_W-1:0] read_word;
  logic [    BRANCH_W-1:0] late_branch;
  logic                    read_sel;
  logic                    read_from;

  // The bank flips at the request of the first carrier, which may read.
  assign read_sel     = req_sos ? write_sel : !write_sel;

  assign theta_round  = late_theta + Z_W'(1 << (ZG_BITS - 1));
  assign late_rotated = late_angle + theta_round[Z_W-1:ZG_BITS];
  assign late_branch  = (BRANCHES > 1) ? late_rec.branch : '0;
  assign write_word   = {hold_angle[1], hold_angle[0]};

  // A continual pilot is stored once all its branches have passed, that is
  // when the next carrier index starts or one cycle after the end of symbol.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_en <= 1'b0;
      pending  <= 1'b0;
    end else begin
      write_en <= pending && ((late_valid && late_rec.first && !late_rec.sos) || final_write);
      if (late_valid && late_rec.first) begin
        pending <= late_rec.cp;
      end else if (final_write) begin
        pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (late_valid && late_rec.cp) begin
      hold_angle[late_branch] <= late_rotated;
    end
    if (late_valid && late_rec.first) begin
      pending_ord <= late_rec.cp_ord;
    end
    write_addr <= pending_ord;
    write_hold <= write_word;
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_store
    logic             en;
    logic             we;
    logic [ORD_W-1:0] addr;

    always_comb begin
      if (read_sel != bank[0]) begin
        en   = write_en;
        we   = 1'b1;
        addr = write_addr;
      end else begin
        en   = req_read;
        we   = 1'b0;
        addr = req_addr;
      end
    end

    jcs_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(write_hold),
        .rdata(ram_rdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    read_from <= read_sel;
    read_word <= read_from ? ram_rdata[1] : ram_rdata[0];
  end

  // ---------------------------------------------------------------------------
  // Differences and sums
  // ---------------------------------------------------------------------------
  logic                       diff_valid;
  logic signed [   ANG_W-1:0] diff;
  logic        [BRANCH_W-1:0] diff_branch;
  logic        [         2:0] eos_pipe;

  always_ff @(posedge clk) begin
    diff_branch <= late_branch;
    diff <= $signed(
        late_rotated - ((late_branch == '0) ? read_word[ANG_W-1:0] : read_word[WORD_W-1:ANG_W])
    );
  end

  // ---------------------------------------------------------------------------
  // Phasors of the changes, for the branch variance of a static channel
  // ---------------------------------------------------------------------------
  logic                          phasor_valid;
  logic        [   BRANCH_W-1:0] phasor_branch;
  logic signed [            7:0] phasor_cos_value;
  logic signed [            7:0] phasor_sin_value;
  logic        [           13:0] phasor_power;
  logic        [PHASOR_BITS-1:0] diff_step;
  logic signed [            7:0] diff_cos;
  logic signed [            7:0] diff_sin;

  assign diff_step = PHASOR_BITS'((diff + ANG_W'(1 << (ANG_W - PHASOR_BITS - 1))) >>
                                  (ANG_W - PHASOR_BITS));
  assign diff_cos = phasor_cos(diff_step);
  assign diff_sin = phasor_cos(diff_step - PHASOR_BITS'(32));

  always_ff @(posedge clk) begin
    phasor_branch    <= diff_branch;
    phasor_cos_value <= diff_cos;
    phasor_sin_value <= diff_sin;
    phasor_power     <= 14'(diff_cos * diff_cos) + 14'(diff_sin * diff_sin);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_valid   <= 1'b0;
      phasor_valid <= 1'b0;
      eos_pipe     <= '0;
      done         <= 1'b0;
      final_write  <= 1'b0;
      seen         <= '0;
      prev_seen    <= '0;
      ok           <= 1'b0;
      for (int b = 0; b < MAX_BRANCHES; b++) begin
        sum[b]       <= '0;
        count[b]     <= '0;
        cos_sum[b]   <= '0;
        sin_sum[b]   <= '0;
        power_sum[b] <= '0;
      end
    end else begin
      diff_valid   <= late_valid && late_rec.cp && continuous;
      phasor_valid <= diff_valid;
      eos_pipe     <= {eos_pipe[1:0], late_valid && late_rec.eos};
      done         <= eos_pipe[2];
      final_write  <= late_valid && late_rec.eos;
      if (late_valid) begin
        seen <= (late_rec.sos ? '0 : seen) | (MAX_BRANCHES'(1) << late_branch);
      end
      if (eos_pipe[2]) begin
        prev_seen <= seen;
      end
      if (late_valid && late_rec.sos) begin
        for (int b = 0; b < MAX_BRANCHES; b++) begin
          sum[b]   <= '0;
          count[b] <= '0;
        end
      end else if (diff_valid) begin
        sum[diff_branch]   <= sum[diff_branch] + SUM_W'(diff);
        count[diff_branch] <= count[diff_branch] + 1'b1;
      end
      if (eos_pipe[1]) begin
        ok <= continuous && ((count[0] != '0) || (count[1] != '0)) && (seen == prev_seen);
      end
      if (late_valid && late_rec.sos) begin
        for (int b = 0; b < MAX_BRANCHES; b++) begin
          cos_sum[b]   <= '0;
          sin_sum[b]   <= '0;
          power_sum[b] <= '0;
        end
      end else if (phasor_valid) begin
        cos_sum[phasor_branch]   <= cos_sum[phasor_branch] + COH_W'(phasor_cos_value);
        sin_sum[phasor_branch]   <= sin_sum[phasor_branch] + COH_W'(phasor_sin_value);
        power_sum[phasor_branch] <= power_sum[phasor_branch] + (COH_W + 6)'(phasor_power);
      end
    end
  end

endmodule
