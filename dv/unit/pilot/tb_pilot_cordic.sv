// =============================================================================
// tb_pilot_cordic.sv : vectoring and rotation CORDIC accuracy testbench
// =============================================================================
module tb_pilot_cordic
  import jcs_pkg::*;
  import jcs_pilot_pkg::*;
;

  logic                    clk;
  logic                    rst_n;
  logic                    in_valid;
  logic signed [FFT_W-1:0] in_i;
  logic signed [FFT_W-1:0] in_q;
  logic        [  Z_W-1:0] in_angle;
  logic        [     31:0] in_id;
  logic                    vec_valid;
  logic        [ANG_W-1:0] vec_angle;
  logic        [MAG_W-1:0] vec_mag;
  logic        [     31:0] vec_id;
  logic                    rot_valid;
  logic signed [FFT_W-1:0] rot_i;
  logic signed [FFT_W-1:0] rot_q;
  logic        [     31:0] rot_id;

  jcs_pilot_vector #(
      .TAG_W(32)
  ) u_vector (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_i     (in_i),
      .in_q     (in_q),
      .in_tag   (in_id),
      .out_valid(vec_valid),
      .out_angle(vec_angle),
      .out_mag  (vec_mag),
      .out_tag  (vec_id)
  );

  jcs_pilot_rotate #(
      .TAG_W(32)
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_i     (in_i),
      .in_q     (in_q),
      .in_angle (in_angle),
      .in_tag   (in_id),
      .out_valid(rot_valid),
      .out_i    (rot_i),
      .out_q    (rot_q),
      .out_tag  (rot_id)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  int out_fd;

  always @(posedge clk) begin
    if (rst_n && vec_valid) begin
      $fdisplay(out_fd, "VEC %0d %0d %0d", vec_id, vec_angle, vec_mag);
    end
    if (rst_n && rot_valid) begin
      $fdisplay(out_fd, "ROTC %0d %0d %0d", rot_id, rot_i, rot_q);
    end
  end

  initial begin
    string stim_path;
    string out_path;
    int    fd;
    int    code;
    int    value [3];
    int    count;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $display("TEST FAILED: +stim= and +out= are required");
      $finish;
    end
    fd       = $fopen(stim_path, "r");
    out_fd   = $fopen(out_path, "w");
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_i     = '0;
    in_q     = '0;
    in_angle = '0;
    in_id    = '0;
    count    = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while ($fscanf(
        fd, "%d %d %d", value[0], value[1], value[2]
    ) == 3) begin
      in_valid = 1'b1;
      in_i     = FFT_W'(value[0]);
      in_q     = FFT_W'(value[1]);
      in_angle = Z_W'(value[2]);
      in_id    = 32'(count);
      count++;
      @(negedge clk);
    end
    in_valid = 1'b0;
    repeat (40) @(negedge clk);
    $fclose(out_fd);
    $display("SIMULATION DONE: %0d vectors", count);
    $finish;
  end

endmodule
