// =============================================================================
// jcs_csr_cover.sv : commits, refusals, interrupts and drops
// =============================================================================
module jcs_csr_cover
  import jcs_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input sync_state_e state,
    input logic        land,
    input logic        refuse,
    input logic [ 5:0] commit_error,
    input jcs_cfg_t    shadow,
    input jcs_cfg_t    active,
    input pilot_cfg_t  pilot_shadow,
    input pilot_cfg_t  pilot_active,
    input logic        table_write,
    input logic [ 7:0] irq_raw,
    input logic        drop_unlocked,
    input logic        drop_busy,
    input logic        drop_flush,
    input logic        overrun
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Kind of each landing
  // ---------------------------------------------------------------------------
  logic tables_written;
  logic changed_gain;
  logic changed_if_word;
  logic changed_pilot;
  logic changed_branch;
  logic changed_csi;

  always_ff @(posedge clk) begin
    if (!rst_n || land) begin
      tables_written <= 1'b0;
    end else if (table_write) begin
      tables_written <= 1'b1;
    end
  end

  assign changed_gain    = (shadow.gain_force != active.gain_force)
                        || (shadow.gain_acq != active.gain_acq)
                        || (shadow.gain_trk != active.gain_trk);
  assign changed_if_word = (shadow.if_word != active.if_word);
  assign changed_pilot   = (pilot_shadow != pilot_active) || tables_written;
  assign changed_branch  = (shadow.branch_en != active.branch_en);
  assign changed_csi     = (shadow.csi_scale != active.csi_scale);

  // ---------------------------------------------------------------------------
  // Commit kind crossed with the synchronization state at the landing
  // ---------------------------------------------------------------------------
  c_gain_search :
  cover property (land && changed_gain && state == ST_SEARCH);

  c_gain_freq :
  cover property (land && changed_gain && state == ST_FREQ);

  c_gain_phase :
  cover property (land && changed_gain && state == ST_PHASE);

  c_gain_track :
  cover property (land && changed_gain && state == ST_TRACK);

  c_gain_locked :
  cover property (land && changed_gain && state == ST_LOCKED);

  c_if_word_search :
  cover property (land && changed_if_word && state == ST_SEARCH);

  c_if_word_freq :
  cover property (land && changed_if_word && state == ST_FREQ);

  c_if_word_phase :
  cover property (land && changed_if_word && state == ST_PHASE);

  c_if_word_track :
  cover property (land && changed_if_word && state == ST_TRACK);

  c_if_word_locked :
  cover property (land && changed_if_word && state == ST_LOCKED);

  c_pilot_search :
  cover property (land && changed_pilot && state == ST_SEARCH);

  c_pilot_freq :
  cover property (land && changed_pilot && state == ST_FREQ);

  c_pilot_phase :
  cover property (land && changed_pilot && state == ST_PHASE);

  c_pilot_track :
  cover property (land && changed_pilot && state == ST_TRACK);

  c_pilot_locked :
  cover property (land && changed_pilot && state == ST_LOCKED);

  c_branch_search :
  cover property (land && changed_branch && state == ST_SEARCH);

  c_branch_freq :
  cover property (land && changed_branch && state == ST_FREQ);

  c_branch_phase :
  cover property (land && changed_branch && state == ST_PHASE);

  c_branch_track :
  cover property (land && changed_branch && state == ST_TRACK);

  c_branch_locked :
  cover property (land && changed_branch && state == ST_LOCKED);

  c_csi_search :
  cover property (land && changed_csi && state == ST_SEARCH);

  c_csi_freq :
  cover property (land && changed_csi && state == ST_FREQ);

  c_csi_phase :
  cover property (land && changed_csi && state == ST_PHASE);

  c_csi_track :
  cover property (land && changed_csi && state == ST_TRACK);

  c_csi_locked :
  cover property (land && changed_csi && state == ST_LOCKED);

  // ---------------------------------------------------------------------------
  // Refusals, one per check of the sequencer
  // ---------------------------------------------------------------------------
  c_refused_spacing :
  cover property (refuse ##1 commit_error[0]);

  c_refused_shift :
  cover property (refuse ##1 commit_error[1]);

  c_refused_cp_mode1 :
  cover property (refuse ##1 commit_error[2]);

  c_refused_cp_mode2 :
  cover property (refuse ##1 commit_error[3]);

  c_refused_cp_mode3 :
  cover property (refuse ##1 commit_error[4]);

  c_refused_delay :
  cover property (refuse ##1 commit_error[5]);

  // ---------------------------------------------------------------------------
  // Interrupts raised and cleared
  // ---------------------------------------------------------------------------
  c_irq_lock_raised :
  cover property ($rose(irq_raw[0]));

  c_irq_lock_cleared :
  cover property ($fell(irq_raw[0]));

  c_irq_unlock_raised :
  cover property ($rose(irq_raw[1]));

  c_irq_unlock_cleared :
  cover property ($fell(irq_raw[1]));

  c_irq_pair_change_raised :
  cover property ($rose(irq_raw[2]));

  c_irq_pair_change_cleared :
  cover property ($fell(irq_raw[2]));

  c_irq_landed_raised :
  cover property ($rose(irq_raw[3]));

  c_irq_landed_cleared :
  cover property ($fell(irq_raw[3]));

  c_irq_refused_raised :
  cover property ($rose(irq_raw[4]));

  c_irq_refused_cleared :
  cover property ($fell(irq_raw[4]));

  c_irq_drop_raised :
  cover property ($rose(irq_raw[5]));

  c_irq_drop_cleared :
  cover property ($fell(irq_raw[5]));

  c_irq_branch_lost_raised :
  cover property ($rose(irq_raw[6]));

  c_irq_branch_lost_cleared :
  cover property ($fell(irq_raw[6]));

  c_irq_overrun_raised :
  cover property ($rose(irq_raw[7]));

  c_irq_overrun_cleared :
  cover property ($fell(irq_raw[7]));

  // ---------------------------------------------------------------------------
  // Drop causes
  // ---------------------------------------------------------------------------
  c_drop_unlocked :
  cover property (drop_unlocked);

  c_drop_busy :
  cover property (drop_busy);

  c_drop_flush :
  cover property (drop_flush);

  c_drop_overrun :
  cover property (overrun);

endmodule

bind jcs_csr jcs_csr_cover u_csr_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .state        (stat.state),
    .land         (land),
    .refuse       (refuse),
    .commit_error (commit_error),
    .shadow       (shadow),
    .active       (active),
    .pilot_shadow (pilot_shadow),
    .pilot_active (pilot_bank[active.bank]),
    .table_write  (access_grant && u_tables.access_write),
    .irq_raw      (irq_raw),
    .drop_unlocked(stat.ev_drop_unlocked),
    .drop_busy    (stat.ev_drop_busy),
    .drop_flush   (stat.ev_drop_flush),
    .overrun      (stat.ev_overrun)
);
