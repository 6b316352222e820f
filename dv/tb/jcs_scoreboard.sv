// =============================================================================
// jcs_scoreboard.sv : output carriers against the model, MER
// =============================================================================
module jcs_scoreboard
  import jcs_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [TDATA_W-1:0] tdata,
    input logic [TUSER_W-1:0] tuser,
    input logic               tlast,
    input logic               tvalid,
    input logic               tready
);

  // ---------------------------------------------------------------------------
  // Expected carriers, flat over the transmitted symbols
  // ---------------------------------------------------------------------------
  int          sym_offset       [$];
  int          sym_count        [$];
  int          sym_mode         [$];
  bit          sym_model        [$];
  byte         kind             [$];
  real         ideal_re         [$];
  real         ideal_im         [$];
  real         model_re         [$];
  real         model_im         [$];

  // Settings
  real         out_scale;
  real         model_margin_db;
  real         model_bound_db;
  real         mer_floor_db;
  int          expected_k;
  int          dump_fd;

  // Results
  int unsigned errors;
  int unsigned packets;
  int unsigned matched;
  real         run_signal;
  real         run_error;
  real         run_model_error;
  real         run_model_signal;
  real         run_model_diff;
  real         run_paired_error;
  real         worst_diff_db;

  // Packet being received
  int          carrier_next;
  int          packet_symbol;
  bit          packet_disc;
  int          packet_shift;
  int          last_symbol;
  int          base_tx;
  int          base_symbol;
  bit          mapped;
  bit          resync_pending;
  real         got_re           [$];
  real         got_im           [$];

  initial begin
    errors           = 0;
    packets          = 0;
    matched          = 0;
    run_signal       = 0.0;
    run_error        = 0.0;
    run_model_error  = 0.0;
    run_model_signal = 0.0;
    run_model_diff   = 0.0;
    run_paired_error = 0.0;
    worst_diff_db    = -1000.0;
    carrier_next     = 0;
    last_symbol      = -1;
    mapped           = 1'b0;
    dump_fd          = 0;
    if (!$value$plusargs("out_scale=%f", out_scale)) out_scale = 4096.0;
    if (!$value$plusargs("model_margin_db=%f", model_margin_db)) model_margin_db = 0.5;
    if (!$value$plusargs("model_bound_db=%f", model_bound_db)) model_bound_db = 1000.0;
    if (!$value$plusargs("mer_floor_db=%f", mer_floor_db)) mer_floor_db = -1000.0;
    if ($value$plusargs("mode=%d", expected_k))
      expected_k = int'(num_carriers(mode_e'(expected_k)));
    else expected_k = 0;
  end

  // ---------------------------------------------------------------------------
  // Loading
  // ---------------------------------------------------------------------------
  task automatic load(input string path, input string dump_path);
    int    fd;
    int    count;
    int    index;
    int    mode;
    int    guard;
    int    carriers;
    int    has_model;
    int    k;
    real   xr;
    real   xi;
    real   mr;
    real   mi;
    string tag;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "scoreboard: cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%s %d %d %d %d %d\n", tag, index, mode, guard, carriers, has_model);
      if (count != 6) break;
      sym_offset.push_back(kind.size());
      sym_count.push_back(carriers);
      sym_mode.push_back(mode);
      sym_model.push_back(has_model != 0);
      for (int c = 0; c < carriers; c++) begin
        count = $fscanf(fd, "%d %f %f %f %f\n", k, xr, xi, mr, mi);
        if (count != 5) $fatal(1, "scoreboard: short symbol %0d in %s", index, path);
        kind.push_back(byte'(k));
        ideal_re.push_back(xr);
        ideal_im.push_back(xi);
        model_re.push_back(mr);
        model_im.push_back(mi);
      end
    end
    $fclose(fd);
    $display("scoreboard: %0d symbols from %s", sym_offset.size(), path);
    if (dump_path != "") begin
      dump_fd = $fopen(dump_path, "w");
      if (dump_fd == 0) $fatal(1, "scoreboard: cannot write %s", dump_path);
    end
  endtask

  // A new run after a reset or soft restart numbers its symbols from zero again.
  task automatic new_run(input bit cut);
    resync_pending = 1'b1;
    if (cut) carrier_next = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Comparison helpers
  // ---------------------------------------------------------------------------
  function automatic real symbol_error(int tx, bit data_only);
    real sum = 0.0;
    int  base = sym_offset[tx];
    for (int c = 0; c < sym_count[tx]; c++) begin
      if (!data_only || kind[base+c] == 0)
        sum += (got_re[c] - ideal_re[base+c]) ** 2 + (got_im[c] - ideal_im[base+c]) ** 2;
    end
    return sum;
  endfunction

  function automatic int best_symbol();
    int  best = -1;
    real best_error = 0.0;
    real e;
    for (int tx = 0; tx < sym_offset.size(); tx++) begin
      if (sym_count[tx] != got_re.size()) continue;
      e = symbol_error(tx, 1'b1);
      if (best < 0 || e < best_error) begin
        best       = tx;
        best_error = e;
      end
    end
    return best;
  endfunction

  function automatic real db(real ratio);
    return 10.0 * $log10(ratio > 1e-30 ? ratio : 1e-30);
  endfunction

  task automatic finish_packet();
    int  tx;
    int  base;
    real sig = 0.0;
    real err = 0.0;
    real merr = 0.0;
    real diff = 0.0;
    real mpow = 0.0;
    if (!mapped) begin
      tx = best_symbol();
      if (tx < 0) begin
        $error("scoreboard: packet of %0d carriers matches no symbol", got_re.size());
        errors++;
        return;
      end
      base_tx     = tx;
      base_symbol = packet_symbol;
      mapped      = 1'b1;
      $display("scoreboard: symbol %0d is transmitted symbol %0d", packet_symbol, tx);
    end
    tx = base_tx + ((packet_symbol - base_symbol) & 32'hFFFF);
    if (tx >= sym_offset.size() || sym_count[tx] != got_re.size()) begin
      $error("scoreboard: symbol %0d maps to transmitted symbol %0d, outside the stimulus",
             packet_symbol, tx);
      errors++;
      return;
    end
    base = sym_offset[tx];
    for (int c = 0; c < sym_count[tx]; c++) begin
      if (kind[base+c] != 0) continue;
      sig += ideal_re[base+c] ** 2 + ideal_im[base+c] ** 2;
      err += (got_re[c] - ideal_re[base+c]) ** 2 + (got_im[c] - ideal_im[base+c]) ** 2;
      if (sym_model[tx]) begin
        merr += (model_re[base+c] - ideal_re[base+c]) ** 2 + (model_im[base+c] - ideal_im[base+c]) ** 2;
        diff += (got_re[c] - model_re[base+c]) ** 2 + (got_im[c] - model_im[base+c]) ** 2;
        mpow += model_re[base+c] ** 2 + model_im[base+c] ** 2;
      end
    end
    matched++;
    run_signal += sig;
    run_error += err;
    if (sym_model[tx]) begin
      run_model_signal += sig;
      run_model_error += merr;
      run_model_diff += diff;
      run_paired_error += err;
      if (db(diff / mpow) > worst_diff_db) worst_diff_db = db(diff / mpow);
      $display("scoreboard: symbol %5d tx %3d MER %6.2f dB, model %6.2f dB, difference %7.2f dB",
               packet_symbol, tx, db(sig / err), db(sig / merr), db(diff / mpow));
      if (db(diff / mpow) > model_bound_db) begin
        $error("scoreboard: symbol %0d differs from the model by %.2f dB, bound %.2f dB",
               packet_symbol, db(diff / mpow), model_bound_db);
        errors++;
      end
    end else begin
      $display("scoreboard: symbol %5d tx %3d MER %6.2f dB, no model symbol", packet_symbol, tx,
               db(sig / err));
    end
    if (db(sig / err) < mer_floor_db) begin
      $error("scoreboard: symbol %0d MER %.2f dB below %.2f dB", packet_symbol, db(sig / err),
             mer_floor_db);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stream monitor
  // ---------------------------------------------------------------------------
  logic signed [  OUT_W-1:0] beat_i;
  logic signed [  OUT_W-1:0] beat_q;
  logic        [  CSI_W-1:0] beat_csi;
  logic        [  SYM_W-1:0] beat_symbol;
  logic        [  CAR_W-1:0] beat_carrier;
  logic signed [SHIFT_W-1:0] beat_shift;
  logic                      beat_disc;

  assign beat_i       = tdata[15:0];
  assign beat_q       = tdata[31:16];
  assign beat_csi     = tdata[43:32];
  assign beat_symbol  = tuser[15:0];
  assign beat_carrier = tuser[28:16];
  assign beat_shift   = tuser[40:29];
  assign beat_disc    = tuser[41];

  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      if (dump_fd != 0)
        $fdisplay(
            dump_fd,
            "%0d %0d %0d %0d %0d %0d %0d",
            int'(beat_symbol),
            int'(beat_carrier),
            int'(beat_i),
            int'(beat_q),
            int'(beat_csi),
            int'(beat_shift),
            int'(beat_disc)
        );
      if (int'(beat_carrier) != carrier_next) begin
        $error("scoreboard: carrier %0d where %0d was due", beat_carrier, carrier_next);
        errors++;
      end
      if (carrier_next == 0 && resync_pending) begin
        resync_pending = 1'b0;
        mapped         = 1'b0;
        last_symbol    = -1;
      end
      if (carrier_next == 0) begin
        packet_symbol = int'(beat_symbol);

        // Numbers restart after a reacquisition, so the packet is placed anew.
        if (last_symbol >= 0 && packet_symbol <= last_symbol) mapped = 1'b0;
        got_re.delete();
        got_im.delete();
        packet_disc  = beat_disc;
        packet_shift = int'(beat_shift);
        if (last_symbol >= 0 && ((packet_symbol - last_symbol) & 32'hFFFF) == 0) begin
          $error("scoreboard: symbol %0d sent twice", packet_symbol);
          errors++;
        end
        if (last_symbol < 0 && !beat_disc) begin
          $error("scoreboard: first packet %0d without the discontinuity flag", packet_symbol);
          errors++;
        end
        if (last_symbol >= 0 && ((packet_symbol - last_symbol) & 32'hFFFF) != 1 && !beat_disc) begin
          $error("scoreboard: symbol %0d follows %0d without the discontinuity flag",
                 packet_symbol, last_symbol);
          errors++;
        end
      end else if (beat_disc != packet_disc || int'(beat_shift) != packet_shift) begin
        $error("scoreboard: flag or window shift changed inside packet %0d", packet_symbol);
        errors++;
      end
      if (carrier_next != 0 && int'(beat_symbol) != packet_symbol) begin
        $error("scoreboard: symbol number changed inside a packet (%0d, %0d)", packet_symbol,
               beat_symbol);
        errors++;
      end
      if (tdata[TDATA_W-1:44] != '0) begin
        $error("scoreboard: TDATA[63:44] = 0x%05h, not zero", tdata[TDATA_W-1:44]);
        errors++;
      end
      got_re.push_back(real'(beat_i) / out_scale);
      got_im.push_back(real'(beat_q) / out_scale);
      carrier_next = int'(beat_carrier) + 1;
      if (expected_k > 0 && (tlast != (int'(beat_carrier) == expected_k - 1))) begin
        $error("scoreboard: TLAST %0b on carrier %0d of %0d", tlast, beat_carrier, expected_k);
        errors++;
      end
      if (tlast) begin
        packets++;
        last_symbol  = packet_symbol;
        carrier_next = 0;
        if (sym_offset.size() > 0) finish_packet();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Run summary
  // ---------------------------------------------------------------------------
  function automatic real run_mer_db();
    return db(run_signal / run_error);
  endfunction

  function automatic real paired_mer_db();
    return db(run_model_signal / run_paired_error);
  endfunction

  function automatic real model_mer_db();
    return db(run_model_signal / run_model_error);
  endfunction

  task automatic report(input int unsigned min_packets);
    $display("scoreboard: %0d packets, %0d matched, run MER %.2f dB", packets, matched,
             matched > 0 ? run_mer_db() : -1000.0);
    if (run_model_signal > 0.0) begin
      $display("scoreboard: on the symbols the model also put out, MER %.2f dB, model %.2f dB,",
               paired_mer_db(), model_mer_db());
      $display("scoreboard: worst carrier difference from the model %.2f dB", worst_diff_db);
      if (paired_mer_db() < model_mer_db() - model_margin_db) begin
        $error("scoreboard: MER %.2f dB more than %.2f dB below the model's %.2f dB",
               paired_mer_db(), model_margin_db, model_mer_db());
        errors++;
      end
    end
    if (packets < min_packets) begin
      $error("scoreboard: %0d packets, at least %0d expected", packets, min_packets);
      errors++;
    end
    if (carrier_next != 0) begin
      $error("scoreboard: packet cut after %0d carriers", carrier_next);
      errors++;
    end
    if (dump_fd != 0) $fclose(dump_fd);
  endtask

endmodule
