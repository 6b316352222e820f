// =============================================================================
// jcs_csr_seq_formal.sv : commit sequencer proof harness
// =============================================================================
module jcs_csr_seq_formal
  import jcs_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               request,
    input logic                               restart,
    input logic                               boundary,
    input logic                               collecting,
    input logic                               table_busy,
    input logic [SPACING_W-1:0]               spacing,
    input logic [ PSHIFT_W-1:0]               shift,
    input logic [          2:0][CP_LEN_W-1:0] cp_len,
    input logic [         11:0][         1:0] delay
);

  // Short drain interval so that the proof reaches a landing without a boundary
  localparam int DRAIN = 5;
  localparam int SINCE_W = 3;

  logic              land;
  logic              refuse;
  logic              pending;
  logic [       5:0] error;
  logic [BANK_W-1:0] bank_shadow;
  logic [BANK_W-1:0] bank_retiring;
  logic [BANK_W-1:0] bank_active;

  jcs_csr_seq #(
      .DRAIN_CYCLES(DRAIN)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (request),
      .restart       (restart),
      .boundary      (boundary),
      .collecting    (collecting),
      .table_busy    (table_busy),
      .spacing_shadow(spacing),
      .shift_shadow  (shift),
      .cp_len_shadow (cp_len),
      .delay_shadow  (delay),
      .bank_active   (bank_active),
      .land          (land),
      .refuse        (refuse),
      .pending       (pending),
      .error         (error),
      .bank_shadow   (bank_shadow),
      .bank_retiring (bank_retiring)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference checks of the shadow, written apart from the RTL
  // ---------------------------------------------------------------------------
  logic shadow_ok;

  always_comb begin
    shadow_ok = (shift >= 4'd3) &&
                ((7'(spacing) == 7'(shift)) || (7'(spacing) == 7'(shift) * 7'd2) ||
                 (7'(spacing) == 7'(shift) * 7'd3) || (7'(spacing) == 7'(shift) * 7'd4)) &&
                (cp_len[0] <= 9'd64) && (cp_len[1] <= 9'd128) && (cp_len[2] <= 9'd256);
    for (int p = 0; p < 12; p++) begin
      shadow_ok = shadow_ok && (delay[p] != 2'd0);
    end
  end

  // ---------------------------------------------------------------------------
  // Active configuration and timeline of the harness
  // ---------------------------------------------------------------------------
  logic               active_ok;
  logic [SINCE_W-1:0] since;
  logic [SINCE_W-1:0] since_retired;
  logic               request_q;
  logic               land_q;
  logic               refuse_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_active   <= '0;
      active_ok     <= 1'b1;
      since         <= SINCE_W'(DRAIN);
      since_retired <= SINCE_W'(DRAIN);
      request_q     <= 1'b0;
      land_q        <= 1'b0;
      refuse_q      <= 1'b0;
    end else begin
      if (land) begin
        bank_active <= bank_shadow;
        active_ok   <= shadow_ok;
      end
      if (restart) begin
        since         <= SINCE_W'(DRAIN);
        since_retired <= SINCE_W'(DRAIN);
      end else begin
        if (boundary) begin
          since <= SINCE_W'(1);
        end else if (since < SINCE_W'(DRAIN)) begin
          since <= since + 1'b1;
        end
        if (land && boundary) begin
          since_retired <= SINCE_W'(1);
        end else if (land) begin
          since_retired <= (since < SINCE_W'(DRAIN)) ? since + 1'b1 : SINCE_W'(DRAIN);
        end else if (since_retired < SINCE_W'(DRAIN)) begin
          since_retired <= since_retired + 1'b1;
        end
      end
      request_q <= request;
      land_q    <= land;
      refuse_q  <= refuse;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      // No landing inside a window except at its boundary
      assert (!land || boundary || !collecting);

      // Without a boundary only once the symbols of the bank it overwrites
      // have drained, or after a restart
      assert (!land || boundary || (since_retired == SINCE_W'(DRAIN)));

      // Never while a table bank is busy
      assert (!land || !table_busy);

      // A refused configuration never lands and never becomes active
      assert (!land || shadow_ok);
      assert (active_ok);
      assert (!(land && refuse));

      // A request is held until it is decided, and a boundary decides it
      assert (!request_q || pending);
      assert (!(pending && boundary && !table_busy) || land || refuse);

      // Error status follows the last decision
      assert (!refuse_q || (error != '0));
      assert (!land_q || (error == '0));

      // Bank roles stay a permutation of 0, 1 and 2
      assert ((bank_active < 2'd3) && (bank_shadow < 2'd3) && (bank_retiring < 2'd3));
      assert ((bank_active != bank_shadow) && (bank_active != bank_retiring) &&
              (bank_shadow != bank_retiring));
    end
  end

endmodule
