module cuwb_fe_nco
  import cuwb_pkg::*;
#(
    parameter int TRIG_W = 12
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_arm,
    input  logic                     i_abort,
    input  logic signed [ NCO_W-1:0] i_nco_start,
    input  logic                     i_load,
    input  logic signed [ NCO_W-1:0] i_inc,
    input  logic signed [ NCO_W-1:0] i_step,
    input  logic                     i_advance,
    output logic signed [TRIG_W-1:0] o_cos0,
    output logic signed [TRIG_W-1:0] o_sin0,
    output logic signed [TRIG_W-1:0] o_cos1,
    output logic signed [TRIG_W-1:0] o_sin1
);

  localparam int INDEX_W = 10;
  localparam int ADDR_W = 8;
  localparam int MAG_W = 11;

  // phase accumulator
  logic [NCO_W-1:0] phase_r;
  logic [NCO_W-1:0] inc_r;
  logic [NCO_W-1:0] advance_r;
  logic [NCO_W-1:0] next_inc_r;
  logic [NCO_W-1:0] next_step_r;
  logic             load_pend_r;
  logic             step_pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_pend_r <= 1'b0;
      step_pend_r <= 1'b0;
    end else if (i_arm || i_abort) begin
      load_pend_r <= 1'b0;
      step_pend_r <= 1'b0;
    end else begin
      step_pend_r <= i_load;
      load_pend_r <= step_pend_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      next_inc_r  <= i_inc;
      next_step_r <= i_step;
    end
  end

  // the step goes into one advance with the old increment, the new increment follows a cycle later
  always_ff @(posedge i_clk) begin
    if (i_arm) begin
      phase_r   <= '0;
      inc_r     <= i_nco_start;
      advance_r <= NCO_W'(i_nco_start <<< 1);
    end else begin
      if (i_advance) begin
        phase_r <= phase_r + advance_r;
      end
      if (step_pend_r) begin
        advance_r <= (inc_r << 1) + next_step_r;
      end else if (load_pend_r) begin
        inc_r     <= next_inc_r;
        advance_r <= next_inc_r << 1;
      end
    end
  end

  // sample phases
  logic [INDEX_W-1:0] index_r[2];

  always_ff @(posedge i_clk) begin
    index_r[0] <= phase_r[NCO_W-1-:INDEX_W];
    index_r[1] <= INDEX_W'((phase_r + inc_r) >> (NCO_W - INDEX_W));
  end

  // quarter-wave lookup
  logic [MAG_W-1:0] direct[2];
  logic [MAG_W-1:0] mirror[2];
  logic signed [TRIG_W-1:0] cos_r[2];
  logic signed [TRIG_W-1:0] sin_r[2];

  for (genvar k = 0; k < 2; k++) begin : g_sample
    logic [1:0] quadrant;
    logic [ADDR_W-1:0] addr;
    logic [MAG_W-1:0] sin_mag;
    logic [MAG_W-1:0] cos_mag;
    logic sin_neg;
    logic cos_neg;

    assign quadrant = index_r[k][INDEX_W-1-:2];
    assign addr = index_r[k][ADDR_W-1:0];

    cuwb_fe_sine_rom u_rom_direct (
        .i_addr (addr),
        .o_value(direct[k])
    );

    cuwb_fe_sine_rom u_rom_mirror (
        .i_addr (~addr),
        .o_value(mirror[k])
    );

    assign sin_mag = quadrant[0] ? mirror[k] : direct[k];
    assign cos_mag = quadrant[0] ? direct[k] : mirror[k];
    assign sin_neg = quadrant[1];
    assign cos_neg = quadrant[1] ^ quadrant[0];

    always_ff @(posedge i_clk) begin
      sin_r[k] <= sin_neg ? -TRIG_W'(sin_mag) : TRIG_W'(sin_mag);
      cos_r[k] <= cos_neg ? -TRIG_W'(cos_mag) : TRIG_W'(cos_mag);
    end
  end

  assign o_cos0 = cos_r[0];
  assign o_sin0 = sin_r[0];
  assign o_cos1 = cos_r[1];
  assign o_sin1 = sin_r[1];

`ifndef SYNTHESIS
  // checks
  a_nco_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |=> !i_load ##1 !i_load);
`endif

endmodule
