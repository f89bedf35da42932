module cuwb_seg_comb_csa #(
    parameter int COUNT  = 3,
    parameter int W      = 8,
    parameter int STAGES = 1
) (
    input  logic         i_clk,
    input  logic [W-1:0] i_term [COUNT],
    output logic [W-1:0] o_sum,
    output logic [W-1:0] o_carry
);

  localparam int LEVELS_PER_STAGE = 3;

  function automatic int remaining(input int count, input int levels);
    remaining = count;
    for (int level = 0; level < levels; level++) begin
      remaining = remaining - remaining / 3;
    end
  endfunction

  function automatic int level_count(input int count);
    level_count = 0;
    for (int left = count; left > 2; left = left - left / 3) begin
      level_count++;
    end
  endfunction

  localparam int LEVELS = level_count(COUNT);

  if (LEVELS == 0 || (LEVELS + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE != STAGES) begin : g_check
    $error("cuwb_seg_comb_csa: STAGES does not match the reduction depth");
  end

  // 3:2 counters, a register after every third level
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int IN = remaining(COUNT, level);
    localparam int OUT = remaining(COUNT, level + 1);
    localparam int GROUPS = IN / 3;

    logic [W-1:0] in_term [ IN];
    logic [W-1:0] out_comb[OUT];
    logic [W-1:0] out_term[OUT];

    if (level == 0) begin : g_first
      assign in_term = i_term;
    end else begin : g_next
      assign in_term = g_level[level-1].out_term;
    end

    always_comb begin
      for (int group = 0; group < GROUPS; group++) begin
        out_comb[2*group] = in_term[3*group] ^ in_term[3*group+1] ^ in_term[3*group+2];
        out_comb[2*group+1] = ((in_term[3*group] & in_term[3*group+1])
          | (in_term[3*group] & in_term[3*group+2])
          | (in_term[3*group+1] & in_term[3*group+2])) << 1;
      end
      for (int rest = 0; rest < IN - 3 * GROUPS; rest++) begin
        out_comb[2*GROUPS+rest] = in_term[3*GROUPS+rest];
      end
    end

    if ((level + 1) % LEVELS_PER_STAGE == 0 || level == LEVELS - 1) begin : g_register
      always_ff @(posedge i_clk) begin
        out_term <= out_comb;
      end
    end else begin : g_pass
      assign out_term = out_comb;
    end
  end

  assign o_sum   = g_level[LEVELS-1].out_term[0];
  assign o_carry = g_level[LEVELS-1].out_term[1];

endmodule
