module cuwb_seg_comb_acc #(
    parameter int W      = 56,
    parameter int STAGES = 3
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_clear,
    input  logic         i_valid,
    input  logic         i_first,
    input  logic         i_last,
    input  logic [W-1:0] i_term,
    output logic         o_valid,
    output logic [W-1:0] o_sum
);

  localparam int LIMB_W = (W + STAGES - 1) / STAGES;
  localparam int LIMB_MAX = 24;

  if (LIMB_W > LIMB_MAX || LIMB_W * (STAGES - 1) >= W) begin : g_check
    $error("cuwb_seg_comb_acc: bad limb split");
  end

  logic sum_valid_r;

  // limb k takes a term k cycles after limb 0, with the carry of that same term
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int LOW = stage * LIMB_W;
    localparam int WIDTH = (W - LOW < LIMB_W) ? W - LOW : LIMB_W;

    logic valid_in;
    logic first_in;
    logic last_in;
    logic carry_in;
    // verilator lint_off UNUSEDSIGNAL
    // each stage reads its own limb, and the top carry is dropped
    logic [W-1:0] term_in;
    logic [WIDTH:0] limb;
    // verilator lint_on UNUSEDSIGNAL
    logic [WIDTH-1:0] acc_r;

    if (stage == 0) begin : g_first
      assign valid_in = i_valid;
      assign first_in = i_first;
      assign last_in  = i_last;
      assign carry_in = 1'b0;
      assign term_in  = i_term;
    end else begin : g_next
      assign valid_in = g_stage[stage-1].g_carry.valid_r;
      assign first_in = g_stage[stage-1].g_carry.first_r;
      assign last_in  = g_stage[stage-1].g_carry.last_r;
      assign carry_in = g_stage[stage-1].g_carry.carry_r;
      assign term_in  = g_stage[stage-1].g_carry.term_r;
    end

    assign limb = (WIDTH + 1)'(first_in ? '0 : acc_r) + (WIDTH + 1)'(term_in[LOW+:WIDTH])
      + (WIDTH + 1)'(carry_in);

    always_ff @(posedge i_clk) begin
      if (valid_in) begin
        acc_r <= limb[WIDTH-1:0];
      end
    end

    assign o_sum[LOW+:WIDTH] = acc_r;

    if (stage < STAGES - 1) begin : g_carry
      logic valid_r;
      logic first_r;
      logic last_r;
      logic carry_r;
      logic [W-1:0] term_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_clear) begin
          valid_r <= 1'b0;
        end else begin
          valid_r <= valid_in;
        end
      end

      always_ff @(posedge i_clk) begin
        first_r <= first_in;
        last_r  <= last_in;
        carry_r <= valid_in && limb[WIDTH];
        term_r  <= term_in;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= g_stage[STAGES-1].valid_in && g_stage[STAGES-1].last_in;
    end
  end

  assign o_valid = sum_valid_r;

`ifndef SYNTHESIS
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      open_r <= 1'b0;
    end else if (i_valid) begin
      open_r <= !i_last;
    end
  end

  property p_term_in_sum;
    @(posedge i_clk) disable iff (!i_rst_n || i_clear) i_valid && !i_first |-> open_r;
  endproperty
  a_term_in_sum :
  assert property (p_term_in_sum);

`endif

endmodule
