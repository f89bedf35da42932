// driven and sampled through virtual interfaces, out of the linter's sight
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */

interface cuwb_sys_if (
  input logic clk
);
  logic   rst_n;
  longint cycle;
endinterface

interface cuwb_apb_if (
  input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
endinterface

interface cuwb_adc_if (
  input logic clk
);
  logic              valid;
  logic signed [7:0] i0;
  logic signed [7:0] q0;
  logic signed [7:0] i1;
  logic signed [7:0] q1;
  logic              sat;
  logic [5:0]        gain;
  logic              agc_hold;
endinterface

interface cuwb_axis_if (
  input logic clk
);
  logic        tvalid;
  logic        tready;
  logic [31:0] tdata;
  logic        tlast;
endinterface
