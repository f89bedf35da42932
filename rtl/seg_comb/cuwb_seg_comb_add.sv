module cuwb_seg_comb_add #(
    parameter int W      = 48,
    parameter int STAGES = 2
) (
    input  logic         i_clk,
    input  logic [W-1:0] i_a,
    input  logic [W-1:0] i_b,
    output logic [W-1:0] o_sum
);

  localparam int LIMB_W = (W + STAGES - 1) / STAGES;
  localparam int LIMB_MAX = 24;

  if (LIMB_W > LIMB_MAX || LIMB_W * (STAGES - 1) >= W) begin : g_check
    $error("cuwb_seg_comb_add: bad limb split");
  end

  // one limb per stage, carry registered between limbs
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int LOW = stage * LIMB_W;
    localparam int WIDTH = (W - LOW < LIMB_W) ? W - LOW : LIMB_W;

    // verilator lint_off UNUSEDSIGNAL
    // each stage reads its own limb, and the top carry is dropped
    logic [W-1:0] a_in;
    logic [W-1:0] b_in;
    logic [WIDTH:0] limb;
    // verilator lint_on UNUSEDSIGNAL
    logic [W-1:0] sum_in;
    logic carry_in;
    logic [W-1:0] sum_r;

    if (stage == 0) begin : g_first
      assign a_in     = i_a;
      assign b_in     = i_b;
      assign sum_in   = '0;
      assign carry_in = 1'b0;
    end else begin : g_next
      assign a_in     = g_stage[stage-1].g_carry.a_r;
      assign b_in     = g_stage[stage-1].g_carry.b_r;
      assign sum_in   = g_stage[stage-1].sum_r;
      assign carry_in = g_stage[stage-1].g_carry.carry_r;
    end

    assign limb = (WIDTH + 1)'(a_in[LOW+:WIDTH]) + (WIDTH + 1)'(b_in[LOW+:WIDTH])
      + (WIDTH + 1)'(carry_in);

    always_ff @(posedge i_clk) begin
      sum_r <= sum_in;
      sum_r[LOW+:WIDTH] <= limb[WIDTH-1:0];
    end

    if (stage < STAGES - 1) begin : g_carry
      logic [W-1:0] a_r;
      logic [W-1:0] b_r;
      logic carry_r;

      always_ff @(posedge i_clk) begin
        a_r     <= a_in;
        b_r     <= b_in;
        carry_r <= limb[WIDTH];
      end
    end
  end

  assign o_sum = g_stage[STAGES-1].sum_r;

endmodule
