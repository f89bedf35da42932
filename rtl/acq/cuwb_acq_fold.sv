module cuwb_acq_fold
  import cuwb_pkg::*;
#(
    parameter  int BANKS = ACQ_LANES,
    parameter  int SYMBOL_MAX = SYM_SMP_MAX,
    localparam int ROWS = (SYMBOL_MAX + BANKS) / BANKS,
    localparam int ROW_W = $clog2(ROWS),
    localparam int BANK_W = $clog2(BANKS),
    localparam int ENTRY_W = LAG_W + 1,
    localparam int PORTS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [ENTRY_W-1:0] i_sym_smp,

    // fold writes, at most one per bank
    input logic                             i_wr_buf,
    input logic      [PORTS-1:0]            i_wr_en,
    input logic      [PORTS-1:0]            i_wr_load,
    input logic      [PORTS-1:0][LAG_W-1:0] i_wr_pos,
    input smp_cplx_t [PORTS-1:0]            i_wr_data,

    // correlator reads and mirror writes
    input  logic                             i_rd_en,
    input  logic                             i_rd_buf,
    input  logic [ENTRY_W-1:0]               i_rd_start,
    output logic [  BANKS-1:0][2*FOLD_W-1:0] o_rd_data,
    input  logic                             i_mir_en,
    input  logic                             i_mir_buf,
    input  logic [  BANKS-1:0][2*FOLD_W-1:0] i_mir_data
);

  typedef logic [2*FOLD_W-1:0] entry_t;

  entry_t [1:0][BANKS-1:0] bank_rd;
  logic [BANKS-1:0][ROW_W-1:0] rd_row;
  logic [BANKS-1:0][ROW_W-1:0] mir_row;
  logic [BANKS-1:0] wr_hit;
  logic [BANKS-1:0] wr_load;
  logic [BANKS-1:0][ROW_W-1:0] wr_row;
  entry_t [BANKS-1:0] wr_sample;
  entry_t [BANKS-1:0] fold_old;
  entry_t [BANKS-1:0] fold_new;

  // row of each bank for a run of BANKS entries from a start entry
  function automatic logic [ROW_W-1:0] run_row(input logic [ENTRY_W-1:0] start,
                                               input logic [BANK_W-1:0] bank);
    logic [ROW_W-1:0] base;
    base = ROW_W'(start >> BANK_W);
    run_row = (bank < start[BANK_W-1:0]) ? base + 1'b1 : base;
  endfunction

  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      rd_row[k]  = run_row(i_rd_start, BANK_W'(k));
      mir_row[k] = run_row(i_sym_smp, BANK_W'(k));
    end
  end

  // fold request per bank
  always_comb begin
    wr_hit    = '0;
    wr_load   = '0;
    wr_row    = '0;
    wr_sample = '0;
    for (int k = 0; k < BANKS; k++) begin
      for (int j = 0; j < PORTS; j++) begin
        if (i_wr_en[j] && (i_wr_pos[j][BANK_W-1:0] == BANK_W'(k))) begin
          wr_hit[k]    = 1'b1;
          wr_load[k]   = i_wr_load[j];
          wr_row[k]    = ROW_W'(i_wr_pos[j] >> BANK_W);
          wr_sample[k] = {FOLD_W'(i_wr_data[j].re), FOLD_W'(i_wr_data[j].im)};
        end
      end
    end
  end

  // read-modify-write of one fold position, shared by both buffers
  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      logic signed [FOLD_W-1:0] re;
      logic signed [FOLD_W-1:0] im;
      re = wr_sample[k][2*FOLD_W-1:FOLD_W];
      im = wr_sample[k][FOLD_W-1:0];
      if (!wr_load[k]) begin
        re = re + fold_old[k][2*FOLD_W-1:FOLD_W];
        im = im + fold_old[k][FOLD_W-1:0];
      end
      fold_new[k] = {re, im};
    end
  end

  assign fold_old = bank_rd[i_wr_buf];

  // the fold buffer reads and writes the fold row, the other one serves the correlator
  for (genvar f = 0; f < 2; f++) begin : g_buf
    logic fold_side;
    logic fold_write;
    logic mirror;

    // Writes are held off in reset, because the enables come from registers
    // that only take their reset value at the first clock edge.
    assign fold_side = (i_wr_buf == 1'(f));
    assign fold_write = i_rst_n && fold_side;
    assign mirror = i_rst_n && !fold_side && i_mir_en && (i_mir_buf == 1'(f));

    for (genvar k = 0; k < BANKS; k++) begin : g_bank
      cuwb_regfile_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(2 * FOLD_W)
      ) u_bank (
          .i_clk    (i_clk),
          .i_wr_en  (fold_write ? wr_hit[k] : mirror),
          .i_wr_addr(fold_side ? wr_row[k] : mir_row[k]),
          .i_wr_data(fold_side ? fold_new[k] : i_mir_data[k]),
          .i_rd_addr(fold_side ? wr_row[k] : rd_row[k]),
          .o_rd_data(bank_rd[f][k])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      o_rd_data <= bank_rd[i_rd_buf];
    end
  end

`ifndef SYNTHESIS
  property p_wr_banks_distinct;
    @(posedge i_clk) disable iff (!i_rst_n) $countones(
        wr_hit
    ) == $countones(
        i_wr_en
    );
  endproperty
  property p_read_other_buffer;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> (i_rd_buf != i_wr_buf);
  endproperty
  property p_mirror_other_buffer;
    @(posedge i_clk) disable iff (!i_rst_n) i_mir_en |-> (i_mir_buf != i_wr_buf);
  endproperty
  property p_rd_start_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> (i_rd_start < i_sym_smp);
  endproperty
  a_wr_banks_distinct :
  assert property (p_wr_banks_distinct);
  a_read_other_buffer :
  assert property (p_read_other_buffer);
  a_mirror_other_buffer :
  assert property (p_mirror_other_buffer);
  a_rd_start_range :
  assert property (p_rd_start_range);
`endif

endmodule
