module cuwb_tb_systime;
  import cuwb_pkg::*;

  // SYSTIME_LO wraps into SYSTIME_HI after 2^25 cycles
  localparam longint WRAP_CYCLE = longint'(1) << 25;
  localparam logic [11:0] ADDR_LO = 12'h018;
  localparam logic [11:0] ADDR_HI = 12'h01C;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic agc_hold;
  logic sts_tready;
  longint cycle = 0;
  longint setup_cycle;
  int checks = 0;
  int errors = 0;

  always #1 clk = ~clk;

  cuwb_top dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_adc_valid (1'b0),
      .i_adc_i0    ('0),
      .i_adc_q0    ('0),
      .i_adc_i1    ('0),
      .i_adc_q1    ('0),
      .i_adc_sat   (1'b0),
      .i_adc_gain  ('0),
      .o_agc_hold  (agc_hold),
      .i_sts_tvalid(1'b0),
      .o_sts_tready(sts_tready),
      .i_sts_tdata ('0),
      .i_sts_tlast (1'b0),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (1'b0),
      .i_paddr     (paddr),
      .i_pwdata    ('0),
      .i_pstrb     ('0),
      .i_pprot     ('0),
      .o_prdata    (prdata),
      .o_pready    (pready),
      .o_pslverr   (pslverr),
      .o_irq       (irq)
  );

  // cycle 0 is the first cycle after reset, where the system time is zero
  always @(posedge clk) begin
    cycle <= rst_n ? cycle + 1 : 0;
    if (psel && !penable) begin
      setup_cycle <= cycle;
    end
  end

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output longint at);
    psel  <= 1'b1;
    paddr <= addr;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    data = prdata;
    at = setup_cycle;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic check(input string what, input logic [31:0] expected, input logic [31:0] got);
    checks++;
    if (got !== expected) begin
      errors++;
      $display("MISMATCH %s: expected 0x%08h got 0x%08h", what, expected, got);
    end
  endtask

  // one LO read and one HI read, setup cycles given
  task automatic pair(input longint lo_at, input longint hi_at, input string what);
    logic [31:0] data;
    longint at;
    logic [39:0] latched;

    while (cycle < lo_at) @(posedge clk);
    read(ADDR_LO, data, at);
    latched = 40'(at) * 40'd128;
    check($sformatf("%s SYSTIME_LO at cycle %0d", what, at), latched[31:0], data);
    while (cycle < hi_at) @(posedge clk);
    read(ADDR_HI, data, at);
    check($sformatf("%s SYSTIME_HI at cycle %0d", what, at), 32'(latched[39:32]), data);
  endtask

  initial begin
    logic [31:0] data;
    longint at;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    read(ADDR_HI, data, at);
    check("SYSTIME_HI before any SYSTIME_LO read", 0, data);
    pair(2, 40, "after reset");

    // LO read before the wrap, HI read after it, then both after it
    pair(WRAP_CYCLE - 4, WRAP_CYCLE + 8, "across the wrap");
    pair(WRAP_CYCLE + 16, WRAP_CYCLE + 17, "after the wrap");
    while (cycle < WRAP_CYCLE + 64) @(posedge clk);
    read(ADDR_HI, data, at);
    check("SYSTIME_HI held without a SYSTIME_LO read", 1, data);

    if (errors == 0 && checks > 0) $display("RESULT PASS systime cycles %0d checks %0d", cycle, checks);
    else $display("RESULT FAIL systime cycles %0d checks %0d errors %0d", cycle, checks, errors);
    $finish;
  end

endmodule
