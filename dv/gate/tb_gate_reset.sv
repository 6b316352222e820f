// =============================================================================
// tb_gate_reset.sv : control outputs of the netlist after reset from X
// =============================================================================
`timescale 1ns / 1ps

module tb_gate_reset;

  localparam int BRANCHES = 1;
  localparam int ADC_W = 12;
  localparam int TDATA_W = 64;
  localparam int TUSER_W = 42;
  localparam int PADDR_W = 12;
  localparam int PDATA_W = 32;
  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 600;
  localparam int TRAFFIC_CYCLES = 1500;
  localparam logic [PADDR_W-1:0] REG_CTRL = 12'h000;
  localparam logic [PADDR_W-1:0] REG_UNMAPPED = 12'hF00;

  logic                      clk;
  logic                      rst_n;
  logic [BRANCHES*ADC_W-1:0] adc_data;
  logic [      BRANCHES-1:0] adc_valid;
  logic [       TDATA_W-1:0] m_axis_tdata;
  logic [       TUSER_W-1:0] m_axis_tuser;
  logic                      m_axis_tlast;
  logic                      m_axis_tvalid;
  logic                      m_axis_tready;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [       PADDR_W-1:0] paddr;
  logic [       PDATA_W-1:0] pwdata;
  logic [     PDATA_W/8-1:0] pstrb;
  logic [       PDATA_W-1:0] prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;

  // Netlist of the flow, no parameters
  jcs_ofdm dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_data     (adc_data),
      .adc_valid    (adc_valid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  initial clk = 1'b0;
  always #1.2815 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Unknown control outputs, counted once reset has been released
  // ---------------------------------------------------------------------------
  logic   checking;
  integer unknown_tvalid;
  integer unknown_tlast;
  integer unknown_tuser;
  integer unknown_pready;
  integer unknown_pslverr;
  integer unknown_irq;
  integer checked;

  initial begin
    checking        = 1'b0;
    unknown_tvalid  = 0;
    unknown_tlast   = 0;
    unknown_tuser   = 0;
    unknown_pready  = 0;
    unknown_pslverr = 0;
    unknown_irq     = 0;
    checked         = 0;
  end

  always @(posedge clk) begin
    if (checking) begin
      checked = checked + 1;
      if ($isunknown(m_axis_tvalid)) unknown_tvalid = unknown_tvalid + 1;
      if ($isunknown(m_axis_tlast)) unknown_tlast = unknown_tlast + 1;
      if ($isunknown(m_axis_tuser)) unknown_tuser = unknown_tuser + 1;
      if ($isunknown(pready)) unknown_pready = unknown_pready + 1;
      if ($isunknown(pslverr)) unknown_pslverr = unknown_pslverr + 1;
      if ($isunknown(irq)) unknown_irq = unknown_irq + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // APB read, signals change on the falling edge
  // ---------------------------------------------------------------------------
  task automatic apb_read(input logic [PADDR_W-1:0] addr);
    integer waited;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    while (pready !== 1'b1 && waited < 1000) begin
      @(negedge clk);
      waited = waited + 1;
    end
    $display("tb: read 0x%03h prdata 0x%08h pslverr %b after %0d waits", addr, prdata, pslverr,
             waited);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  integer cycle;
  integer unknown;

  initial begin
    rst_n         = 1'b0;
    adc_data      = '0;
    adc_valid     = '0;
    m_axis_tready = 1'b1;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n    = 1'b1;
    checking = 1'b1;

    // Idle through the table clear, then one register and one unmapped read
    repeat (IDLE_CYCLES) @(negedge clk);
    apb_read(REG_CTRL);
    apb_read(REG_UNMAPPED);

    // ADC strobes every six cycles with a small ramp
    for (cycle = 0; cycle < TRAFFIC_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      adc_valid = (cycle % 6 == 0) ? '1 : '0;
      adc_data  = (BRANCHES * ADC_W)'(cycle * 37);
    end

    unknown = unknown_tvalid + unknown_tlast + unknown_tuser + unknown_pready + unknown_pslverr
        + unknown_irq;
    $display("tb: %0d cycles checked after reset", checked);
    $display(
        "tb: unknown cycles m_axis_tvalid %0d tlast %0d tuser %0d pready %0d pslverr %0d irq %0d",
        unknown_tvalid, unknown_tlast, unknown_tuser, unknown_pready, unknown_pslverr, unknown_irq);
    if (unknown == 0 && checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
