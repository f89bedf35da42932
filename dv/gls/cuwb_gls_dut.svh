  localparam int RESET_CYCLES = 8;
  localparam int WAIT_LIMIT = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic signed [7:0] adc_i0 = '0;
  logic signed [7:0] adc_q0 = '0;
  logic signed [7:0] adc_i1 = '0;
  logic signed [7:0] adc_q1 = '0;
  logic adc_sat = 1'b0;
  logic [5:0] adc_gain = '0;
  logic agc_hold;
  logic sts_tvalid = 1'b0;
  logic sts_tready;
  logic [31:0] sts_tdata = '0;
  logic sts_tlast = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  always #1 clk = ~clk;

  cuwb_top dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_adc_valid (1'b1),
    .i_adc_i0    (adc_i0),
    .i_adc_q0    (adc_q0),
    .i_adc_i1    (adc_i1),
    .i_adc_q1    (adc_q1),
    .i_adc_sat   (adc_sat),
    .i_adc_gain  (adc_gain),
    .o_agc_hold  (agc_hold),
    .i_sts_tvalid(sts_tvalid),
    .o_sts_tready(sts_tready),
    .i_sts_tdata (sts_tdata),
    .i_sts_tlast (sts_tlast),
    .i_psel      (psel),
    .i_penable   (penable),
    .i_pwrite    (pwrite),
    .i_paddr     (paddr),
    .i_pwdata    (pwdata),
    .i_pstrb     (pstrb),
    .i_pprot     (3'b000),
    .o_prdata    (prdata),
    .o_pready    (pready),
    .o_pslverr   (pslverr),
    .o_irq       (irq)
  );

  // Inputs change 0.2 ns after the rising edge and outputs are sampled on the
  // falling edge, so every sample sees the settled state of its cycle.
  task automatic next_cycle();
    @(posedge clk);
    #0.2;
  endtask

  // one APB transfer, with done low when PREADY stays low for WAIT_LIMIT cycles
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              output logic [31:0] rdata, output logic slverr, output bit done);
    int waited = 0;

    done = 1'b0;
    rdata = '0;
    slverr = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : 32'h0;
    pstrb = write ? 4'hF : 4'h0;
    next_cycle();

    penable = 1'b1;
    while (!done && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
      done = pready === 1'b1;
      rdata = prdata;
      slverr = pslverr;
      next_cycle();
    end
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask
