// =============================================================================
// jcs_fft_ctrl.sv : FFT job sequencer and operation issue
// =============================================================================
module jcs_fft_ctrl
  import jcs_pkg::*;
  import jcs_fft_pkg::*;
#(
    parameter int BRANCHES = 1,
    localparam int NUM_BUF = 2 * BRANCHES + 1,
    localparam int BUF_W = $clog2(NUM_BUF)
) (
    input logic clk,
    input logic rst_n,
    input logic restart,

    // Transform jobs
    input  logic                            job_valid,
    output logic                            job_pop,
    input  desc_t                           job_desc,
    input  logic  [BRANCHES-1:0]            job_has,
    input  logic  [BRANCHES-1:0][BUF_W-1:0] job_buf,

    // Engine buffers
    output logic               claim_req,
    input  logic               claim_grant,
    input  logic [  BUF_W-1:0] claim_buf,
    output logic [NUM_BUF-1:0] release_mask,

    // Grid channel
    jcs_cplx_if.dst grid,

    // Datapath
    input  logic dp_busy,
    input  logic peak16,
    input  logic peak15,
    output logic peak_clear,

    output logic                op_valid,
    output logic [         1:0] op_kind,
    output logic [  ADDR_W-1:0] op_a,
    output logic [  ADDR_W-1:0] op_b,
    output logic [ ANGLE_W-1:0] op_angle,
    output logic                op_inverse,
    output logic [   BUF_W-1:0] op_rd_buf,
    output logic [   BUF_W-1:0] op_wr_buf,
    output logic [ SCALE_W-1:0] op_shift,
    output logic [BRANCH_W-1:0] op_branch,
    output logic [   CAR_W-1:0] op_index,
    output logic                op_first,
    output logic                op_last,

    output logic              ld_valid,
    output logic [ BUF_W-1:0] ld_buf,
    output logic [ADDR_W-1:0] ld_addr,
    output logic [WORD_W-1:0] ld_data,

    // Results
    output desc_t                           sym_desc,
    output logic  [BRANCHES-1:0][EXP_W-1:0] sym_exp,
    output logic  [   EXP_W-1:0]            prof_exp,
    input  logic                            prof_room
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_CLAIM,
    ST_STAGE,
    ST_DRAIN,
    ST_READ,
    ST_READ_END,
    ST_LOAD_CLAIM,
    ST_LOAD,
    ST_PROF,
    ST_PROF_END
  } state_e;

  state_e                           state;
  logic                             profile;
  logic   [BRANCHES-1:0]            has;
  logic   [BRANCHES-1:0][BUF_W-1:0] input_buf;
  mode_e                            mode;
  logic   [BRANCH_W-1:0]            branch;
  logic   [ STAGE_W-1:0]            stage;
  logic   [  ADDR_W-2:0]            count;
  logic   [   BUF_W-1:0]            src;
  logic   [   BUF_W-1:0]            dst;
  logic   [ SCALE_W-1:0]            shift;
  logic   [EXPACC_W-1:0]            exp_acc;
  logic   [BRANCHES-1:0][BUF_W-1:0] res_buf;
  logic   [   CAR_W-1:0]            carrier;
  logic   [  ADDR_W-1:0]            bin;
  logic   [   BUF_W-1:0]            load_buf;
  logic                             load_first;
  logic   [   EXP_W-1:0]            grid_exp;

  // ---------------------------------------------------------------------------
  // Branch order
  // ---------------------------------------------------------------------------
  function automatic logic [BRANCH_W-1:0] first_branch(logic [BRANCHES-1:0] set);
    logic [BRANCH_W-1:0] found;
    found = '0;
    for (int n = BRANCHES - 1; n >= 0; n--) begin
      if (set[n]) begin
        found = BRANCH_W'(n);
      end
    end
    return found;
  endfunction

  function automatic logic [BRANCH_W-1:0] last_branch(logic [BRANCHES-1:0] set);
    logic [BRANCH_W-1:0] found;
    found = '0;
    for (int n = 0; n < BRANCHES; n++) begin
      if (set[n]) begin
        found = BRANCH_W'(n);
      end
    end
    return found;
  endfunction

  // Branches of the set above the given one
  function automatic logic [BRANCHES-1:0] above(logic [BRANCHES-1:0] set,
                                                logic [BRANCH_W-1:0] from);
    logic [BRANCHES-1:0] higher;
    for (int n = 0; n < BRANCHES; n++) begin
      higher[n] = set[n] && (n > int'(from));
    end
    return higher;
  endfunction

  // ---------------------------------------------------------------------------
  // Butterfly addresses
  // ---------------------------------------------------------------------------
  logic [        3:0] log2n;
  logic [STAGE_W-1:0] span_bit;  // the address bit that separates the two words
  logic [ ADDR_W-1:0] low_mask;
  logic [ ADDR_W-1:0] count_wide;
  logic [ ADDR_W-1:0] bfly_a;
  logic [ANGLE_W-1:0] bfly_angle;
  logic [ ADDR_W-2:0] count_end;
  logic [  CAR_W-1:0] carrier_end;
  logic [ ADDR_W-1:0] bin_start;
  logic [ ADDR_W-1:0] bin_mask;

  assign log2n       = fft_log2(mode);
  assign span_bit    = STAGE_W'(log2n - 4'd1 - stage);
  assign low_mask    = (ADDR_W'(1) << span_bit) - ADDR_W'(1);
  assign count_wide  = ADDR_W'(count);
  assign bfly_a      = ((count_wide & ~low_mask) << 1) | (count_wide & low_mask);
  assign bfly_angle  = ANGLE_W'((count_wide & low_mask) << (STAGE_W'(ANGLE_W) - span_bit));
  assign count_end   = (ADDR_W - 1)'((ADDR_W'(1) << (log2n - 4'd1)) - ADDR_W'(1));
  assign carrier_end = num_carriers(mode) - CAR_W'(1);
  assign bin_mask    = ADDR_W'(fft_size(mode) - 1'b1);
  assign bin_start   = ADDR_W'(fft_size(mode) - ((BIN_W + 1)'(702) << mode));

  assign claim_req   = (state == ST_CLAIM) || (state == ST_LOAD_CLAIM);
  assign job_pop     = (state == ST_IDLE) && job_valid && !restart;

  logic drained;
  assign drained = !op_valid && !dp_busy;

  logic grid_accept;
  assign grid_accept = grid.valid && grid.ready;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      state        <= ST_IDLE;
      profile      <= 1'b0;
      has          <= '0;
      input_buf    <= '0;
      mode         <= MODE_1;
      branch       <= '0;
      stage        <= '0;
      count        <= '0;
      src          <= '0;
      dst          <= '0;
      shift        <= '0;
      exp_acc      <= '0;
      res_buf      <= '0;
      sym_exp      <= '0;
      sym_desc     <= '0;
      carrier      <= '0;
      bin          <= '0;
      load_buf     <= '0;
      load_first   <= 1'b0;
      grid_exp     <= '0;
      prof_exp     <= '0;
      grid.ready   <= 1'b0;
      release_mask <= '0;
      peak_clear   <= 1'b0;
      op_valid     <= 1'b0;
      ld_valid     <= 1'b0;
    end else begin
      release_mask <= '0;
      peak_clear   <= 1'b0;
      op_valid     <= 1'b0;
      ld_valid     <= 1'b0;

      unique case (state)
        ST_IDLE: begin
          if (job_valid) begin
            profile <= 1'b0;
            has <= job_has;
            input_buf <= job_buf;
            sym_desc <= job_desc;
            mode <= (job_desc.mode == MODE_1 || job_desc.mode == MODE_2) ? job_desc.mode : MODE_3;
            branch <= first_branch(job_has);
            peak_clear <= 1'b1;
            state <= ST_CLAIM;
          end else if (grid.valid) begin
            profile <= 1'b1;
            mode    <= MODE_1;
            state   <= ST_LOAD_CLAIM;
          end
        end

        ST_LOAD_CLAIM: begin
          if (claim_grant) begin
            load_buf   <= claim_buf;
            load_first <= 1'b1;
            peak_clear <= 1'b1;
            grid.ready <= 1'b1;
            state      <= ST_LOAD;
          end
        end

        ST_LOAD: begin
          if (grid_accept) begin
            ld_valid <= 1'b1;
            ld_buf   <= load_buf;
            ld_addr  <= ADDR_W'(grid.index[GRID_W-1:0]);
            ld_data  <= {grid.q, grid.i};
            if (load_first) begin
              grid_exp   <= grid.exponent;
              load_first <= 1'b0;
            end
            if (grid.last) begin
              grid.ready <= 1'b0;
              state      <= ST_CLAIM;
            end
          end
        end

        // Scratch buffer, then the first stage; a window is 16-bit, so its
        // first stage never scales.
        ST_CLAIM: begin
          if (claim_grant) begin
            src        <= profile ? load_buf : input_buf[branch];
            dst        <= claim_buf;
            stage      <= '0;
            count      <= '0;
            shift      <= profile ? stage_shift(peak16, peak15) : '0;
            exp_acc    <= profile ? EXPACC_W'(stage_shift(peak16, peak15)) : '0;
            peak_clear <= 1'b1;
            state      <= ST_STAGE;
          end
        end

        ST_STAGE: begin
          op_valid  <= 1'b1;
          op_kind   <= OP_BFLY;
          op_a      <= bfly_a;
          op_b      <= bfly_a | (ADDR_W'(1) << span_bit);
          op_angle  <= bfly_angle;
          op_rd_buf <= src;
          op_wr_buf <= dst;
          op_shift  <= shift;
          count     <= count + 1'b1;
          if (count == count_end) begin
            state <= ST_DRAIN;
          end
        end

        ST_DRAIN: begin
          if (drained) begin
            peak_clear <= 1'b1;
            if (stage == STAGE_W'(log2n - 4'd1)) begin
              release_mask[src] <= 1'b1;
              res_buf[branch]   <= dst;
              if (profile) begin
                prof_exp <= EXP_W'(EXPACC_W'(grid_exp) + exp_acc);
                count    <= '0;
                state    <= ST_PROF;
              end else begin
                sym_exp[branch] <= EXP_W'(exp_acc);
                if (above(has, branch) != '0) begin
                  branch <= first_branch(above(has, branch));
                  state  <= ST_CLAIM;
                end else begin
                  branch  <= first_branch(has);
                  carrier <= '0;
                  bin     <= bin_start;
                  state   <= ST_READ;
                end
              end
            end else begin
              stage   <= stage + 1'b1;
              src     <= dst;
              dst     <= src;
              count   <= '0;
              shift   <= stage_shift(peak16, peak15);
              exp_acc <= exp_acc + EXPACC_W'(stage_shift(peak16, peak15));
              state   <= ST_STAGE;
            end
          end
        end

        // Carriers in ascending order, branches interleaved per carrier
        ST_READ: begin
          op_valid  <= 1'b1;
          op_kind   <= OP_CAR;
          op_a      <= bit_reverse(bin, mode);
          op_rd_buf <= res_buf[branch];
          op_branch <= branch;
          op_index  <= carrier;
          op_first  <= (carrier == '0) && (branch == first_branch(has));
          op_last   <= (carrier == carrier_end) && (branch == last_branch(has));
          if (above(has, branch) != '0) begin
            branch <= first_branch(above(has, branch));
          end else begin
            branch  <= first_branch(has);
            carrier <= carrier + 1'b1;
            bin     <= (bin + 1'b1) & bin_mask;
            if (carrier == carrier_end) begin
              state <= ST_READ_END;
            end
          end
        end

        ST_READ_END: begin
          if (drained) begin
            for (int n = 0; n < BRANCHES; n++) begin
              if (has[n]) begin
                release_mask[res_buf[n]] <= 1'b1;
              end
            end
            state <= ST_IDLE;
          end
        end

        // One point per cycle while the profile FIFO has room
        ST_PROF: begin
          if (prof_room) begin
            op_valid  <= 1'b1;
            op_kind   <= OP_PROF;
            op_a      <= bit_reverse(ADDR_W'(count), MODE_1);
            op_rd_buf <= res_buf[branch];
            op_index  <= CAR_W'(count);
            op_last   <= (count == (ADDR_W - 1)'(GRID_N - 1));
            count     <= count + 1'b1;
            if (count == (ADDR_W - 1)'(GRID_N - 1)) begin
              state <= ST_PROF_END;
            end
          end
        end

        ST_PROF_END: begin
          if (drained) begin
            release_mask[res_buf[branch]] <= 1'b1;
            state                         <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  assign op_inverse = profile;

endmodule
