module cuwb_csr_regs
  import cuwb_pkg::*;
  import cuwb_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic                  o_irq,

    // commands, valid in the setup cycle
    output logic o_cmd_start,
    output logic o_cmd_abort,
    output logic o_cmd_flush,

    output cfg_t            o_prog,
    output logic [TS_W-1:0] o_systime,

    // status, events and results
    input logic                   i_busy,
    input phase_t                 i_phase,
    input logic                   i_draining,
    input logic                   i_flush_req,
    input logic                   i_result_valid,
    input logic   [    EVT_W-1:0] i_evt_set,
    input logic                   i_false_det,
    input logic                   i_sfd_timeout,
    input logic                   i_pre_loss,
    input word_t  [RES_WORDS-1:0] i_res,

    // cir window
    output cir_rd_t                  o_cir_rd,
    input  logic    [APB_DATA_W-1:0] i_pre_cir_data,
    input  logic    [APB_DATA_W-1:0] i_sts_cir_data
);

  localparam int TICK_LO_W = 16;
  localparam int SUBCHIP_W = 7;
  localparam int TICK_HI_W = TS_W - SUBCHIP_W - TICK_LO_W;
  localparam int WAIT_W = $clog2(CIR_RD_LAT + 1);

  typedef enum logic [1:0] {
    CIR_SRC_NONE,
    CIR_SRC_PRE,
    CIR_SRC_STS
  } cir_src_t;

  // register state
  cfg_t                     prog_r;
  cfg_t                     prog_nxt;
  logic     [    EVT_W-1:0] events_r;
  logic     [    EVT_W-1:0] events_nxt;
  logic     [    EVT_W-1:0] irq_en_r;
  logic     [    EVT_W-1:0] irq_en_nxt;
  logic     [    CNT_W-1:0] cnt_false_det_r;
  logic     [    CNT_W-1:0] cnt_false_det_nxt;
  logic     [    CNT_W-1:0] cnt_sfd_to_r;
  logic     [    CNT_W-1:0] cnt_sfd_to_nxt;
  logic     [    CNT_W-1:0] cnt_pre_loss_r;
  logic     [    CNT_W-1:0] cnt_pre_loss_nxt;
  logic     [    EVT_W-1:0] evt_set;
  logic                     sfd_to_only;
  logic                     pre_loss;
  logic                     cir_mem_r;
  logic     [          1:0] cir_page_r;
  logic     [          1:0] cir_field_r;
  logic                     cir_mem_nxt;
  logic     [          1:0] cir_page_nxt;
  logic     [          1:0] cir_field_nxt;
  logic     [TICK_LO_W-1:0] tick_lo_r;
  logic     [TICK_HI_W-1:0] tick_hi_r;
  logic                     tick_lo_full_r;
  logic     [          7:0] systime_hi_r;

  // transfer state
  logic                     setup;
  logic                     stray;
  addr_t                    addr;
  word_t                    rd_word;
  logic                     mapped;
  logic                     writable;
  logic                     cir_hit;
  logic                     cir_exists;
  cir_src_t                 cir_src;
  logic                     cir_go;
  logic                     access_error;
  logic                     pready_r;
  logic                     pslverr_r;
  word_t                    prdata_r;
  logic                     write_r;
  addr_t                    write_addr_r;
  logic     [   WAIT_W-1:0] wait_r;
  cir_src_t                 cir_src_r;
  logic                     write_go;
  word_t                    byte_mask;
  word_t                    write_word;

  assign setup = i_psel && !i_penable;

  // an access phase with no completion pending had its setup cut by a reset
  assign stray = i_psel && i_penable && !pready_r && wait_r == '0;
  assign addr  = {i_paddr[APB_ADDR_W-1:2], 2'b00};

  // word views of the programmed set
  function automatic word_t prog_word(input cfg_t c, input addr_t a);
    prog_word = '0;
    case (a)
      ADDR_PRE_CFG: begin
        prog_word[6:0]  = c.code_len;
        prog_word[12:8] = c.spread;
      end
      ADDR_ACQ_CFG: begin
        prog_word[7:0]   = c.det_factor;
        prog_word[11:8]  = c.lag_tol;
        prog_word[15:12] = c.bin_count;
        prog_word[23:16] = c.conf_factor;
      end
      ADDR_NCO_START: prog_word[NCO_W-1:0] = c.nco_start;
      ADDR_BIN_STEP: prog_word[NCO_W-1:0] = c.bin_step;
      ADDR_SFD_CFG: begin
        prog_word[6:0]   = c.sfd_len;
        prog_word[15:8]  = c.sfd_thr;
        prog_word[27:16] = c.sfd_timeout;
      end
      ADDR_SFD_LOSS: begin
        prog_word[7:0]   = c.loss_frac;
        prog_word[15:8]  = c.loss_count;
        prog_word[17:16] = c.ref_shift;
      end
      ADDR_STS_CFG: begin
        prog_word[1:0]   = c.seg_count_m1;
        prog_word[16:8]  = c.seg_len;
        prog_word[31:24] = c.win_pre;
      end
      ADDR_STS_GAP: prog_word[GAP_W-1:0] = c.gap;
      ADDR_STS_OFFSET: prog_word[OFS_W-1:0] = c.sts_offset;
      ADDR_FE_CFG: begin
        prog_word[3:0]   = c.dc_shift;
        prog_word[15:8]  = c.blank_hold;
        prog_word[31:16] = c.drift_ratio;
      end
      ADDR_FP_CFG: begin
        prog_word[7:0]   = c.noise_factor;
        prog_word[15:8]  = c.peak_frac;
        prog_word[21:16] = c.quantile;
        prog_word[26:24] = c.run_len;
      end
      ADDR_FP_CONS: begin
        prog_word[7:0]   = c.cons_taps;
        prog_word[15:8]  = c.cons_pow;
        prog_word[23:16] = c.rel_frac;
        prog_word[31:24] = c.cons_pre;
      end
      ADDR_RX_TIMEOUT: prog_word[23:0] = c.rx_timeout;
      ADDR_FP_EDGE: prog_word[EDGE_CURV_W-1:0] = c.edge_curv;
      ADDR_NBI_CFG: begin
        prog_word[0]            = c.nbi_en;
        prog_word[8+:NBI_THR_W] = c.nbi_thr;
        prog_word[16+:NBI_MU_W] = c.nbi_mu;
      end
      default: begin
        if (a[11:5] == ADDR_PRE_CODE0[11:5]) begin
          prog_word = c.code[16*a[4:2]+:16];
        end else if (a[11:4] == ADDR_SFD_PAT0[11:4]) begin
          prog_word = c.sfd_pat[16*a[3:2]+:16];
        end
      end
    endcase
  endfunction

  function automatic logic is_prog(input addr_t a);
    is_prog = (a >= ADDR_PRE_CFG && a <= ADDR_NBI_CFG)
        || a == ADDR_SFD_LOSS
        || a == ADDR_FP_EDGE
        || a[11:5] == ADDR_PRE_CODE0[11:5]
        || a[11:4] == ADDR_SFD_PAT0[11:4];
  endfunction

  // read decode, setup cycle
  always_comb begin
    rd_word  = '0;
    mapped   = 1'b1;
    writable = 1'b1;
    cir_hit  = 1'b0;
    case (addr)
      ADDR_ID: begin
        rd_word  = ID_VALUE;
        writable = 1'b0;
      end
      ADDR_VERSION: begin
        rd_word  = VERSION_VALUE;
        writable = 1'b0;
      end
      ADDR_CTRL:          rd_word = '0;
      ADDR_STATUS: begin
        rd_word[0]   = i_busy;
        rd_word[3:1] = i_phase;
        rd_word[4]   = i_draining;
        rd_word[5]   = i_flush_req;
        rd_word[6]   = i_result_valid;
        writable     = 1'b0;
      end
      ADDR_EVENTS:        rd_word[EVT_W-1:0] = events_r;
      ADDR_IRQ_EN:        rd_word[EVT_W-1:0] = irq_en_r;
      ADDR_SYSTIME_LO: begin
        rd_word  = o_systime[31:0];
        writable = 1'b0;
      end
      ADDR_SYSTIME_HI: begin
        rd_word[7:0] = systime_hi_r;
        writable     = 1'b0;
      end
      ADDR_CNT_FALSE_DET: rd_word[CNT_W-1:0] = cnt_false_det_r;
      ADDR_CNT_SFD_TO:    rd_word[CNT_W-1:0] = cnt_sfd_to_r;
      ADDR_CNT_PRE_LOSS:  rd_word[CNT_W-1:0] = cnt_pre_loss_r;
      ADDR_CIR_SEL: begin
        rd_word[0]   = cir_mem_r;
        rd_word[3:2] = cir_page_r;
        rd_word[5:4] = cir_field_r;
      end
      default: begin
        if (is_prog(addr)) begin
          rd_word = prog_word(prog_r, addr);
        end else if (addr >= ADDR_RES_FLAGS && addr <= ADDR_RES_NBI) begin
          rd_word  = i_res[addr[2+:RES_INDEX_W]];
          writable = 1'b0;
        end else if (addr[11:10] == ADDR_CIR_WIN[11:10]) begin
          cir_hit  = 1'b1;
          writable = 1'b0;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // cir window request
  always_comb begin
    cir_exists = cir_mem_r == CIR_MEM_PRE ? !cir_field_r[1] : cir_page_r == '0;
    if (!cir_exists) begin
      cir_src = CIR_SRC_NONE;
    end else if (cir_mem_r == CIR_MEM_PRE) begin
      cir_src = CIR_SRC_PRE;
    end else begin
      cir_src = CIR_SRC_STS;
    end
  end

  assign access_error = !mapped || (i_pwrite && !writable) || (cir_hit && i_busy);
  assign cir_go = setup && cir_hit && !i_pwrite && !i_busy;

  assign o_cir_rd.en    = cir_go && cir_exists;
  assign o_cir_rd.mem   = cir_mem_r;
  assign o_cir_rd.field = cir_field_r;
  assign o_cir_rd.addr  = {cir_page_r, addr[9:2]};

  // apb completion
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r     <= 1'b0;
      pslverr_r    <= 1'b0;
      prdata_r     <= '0;
      write_r      <= 1'b0;
      write_addr_r <= '0;
      wait_r       <= '0;
      cir_src_r    <= CIR_SRC_NONE;
    end else if (setup) begin
      write_r      <= i_pwrite && !access_error;
      write_addr_r <= addr;
      cir_src_r    <= cir_src;
      if (cir_go) begin
        pready_r  <= 1'b0;
        pslverr_r <= 1'b0;
        prdata_r  <= '0;
        wait_r    <= WAIT_W'(CIR_RD_LAT);
      end else begin
        pready_r  <= 1'b1;
        pslverr_r <= access_error;
        prdata_r  <= access_error || i_pwrite ? '0 : rd_word;
      end
    end else if (wait_r != '0) begin
      wait_r <= wait_r - 1'b1;
      if (wait_r == WAIT_W'(1)) begin
        pready_r <= 1'b1;
        case (cir_src_r)
          CIR_SRC_PRE: prdata_r <= i_pre_cir_data;
          CIR_SRC_STS: prdata_r <= i_sts_cir_data;
          default: prdata_r <= '0;
        endcase
      end
    end else if (stray) begin
      pready_r  <= 1'b1;
      pslverr_r <= 1'b1;
      prdata_r  <= '0;
      write_r   <= 1'b0;
    end else begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
      write_r   <= 1'b0;
    end
  end

  assign o_pready = pready_r && i_rst_n;
  assign o_pslverr = pslverr_r;
  assign o_prdata = prdata_r;

  // commands
  assign o_cmd_start = setup && i_pwrite && addr == ADDR_CTRL && i_pstrb[0] && i_pwdata[CTRL_START];
  assign o_cmd_abort = setup && i_pwrite && addr == ADDR_CTRL && i_pstrb[0] && i_pwdata[CTRL_ABORT];
  assign o_cmd_flush = setup && i_pwrite && addr == ADDR_CTRL && i_pstrb[0] && i_pwdata[CTRL_FLUSH];

  // register writes, access cycle
  assign write_go = write_r && pready_r;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  always_comb begin
    prog_nxt      = prog_r;
    irq_en_nxt    = irq_en_r;
    cir_mem_nxt   = cir_mem_r;
    cir_page_nxt  = cir_page_r;
    cir_field_nxt = cir_field_r;
    write_word    = '0;

    if (write_go) begin
      case (write_addr_r)
        ADDR_IRQ_EN: begin
          write_word = (word_t'(irq_en_r) & ~byte_mask) | (i_pwdata & byte_mask);
          irq_en_nxt = write_word[EVT_W-1:0];
        end
        ADDR_CIR_SEL: begin
          write_word[0]   = cir_mem_r;
          write_word[3:2] = cir_page_r;
          write_word[5:4] = cir_field_r;
          write_word      = (write_word & ~byte_mask) | (i_pwdata & byte_mask);
          cir_mem_nxt     = write_word[0];
          cir_page_nxt    = write_word[3:2];
          cir_field_nxt   = write_word[5:4];
        end
        default: begin
          write_word = (prog_word(prog_r, write_addr_r) & ~byte_mask) | (i_pwdata & byte_mask);
          case (write_addr_r)
            ADDR_PRE_CFG: begin
              prog_nxt.code_len = write_word[6:0];
              prog_nxt.spread   = write_word[12:8];
            end
            ADDR_ACQ_CFG: begin
              prog_nxt.det_factor  = write_word[7:0];
              prog_nxt.lag_tol     = write_word[11:8];
              prog_nxt.bin_count   = write_word[15:12];
              prog_nxt.conf_factor = write_word[23:16];
            end
            ADDR_NCO_START:  prog_nxt.nco_start = write_word[NCO_W-1:0];
            ADDR_BIN_STEP:   prog_nxt.bin_step = write_word[NCO_W-1:0];
            ADDR_SFD_CFG: begin
              prog_nxt.sfd_len     = write_word[6:0];
              prog_nxt.sfd_thr     = write_word[15:8];
              prog_nxt.sfd_timeout = write_word[27:16];
            end
            ADDR_SFD_LOSS: begin
              prog_nxt.loss_frac  = write_word[7:0];
              prog_nxt.loss_count = write_word[15:8];
              prog_nxt.ref_shift  = write_word[17:16];
            end
            ADDR_STS_CFG: begin
              prog_nxt.seg_count_m1 = write_word[1:0];
              prog_nxt.seg_len      = write_word[16:8];
              prog_nxt.win_pre      = write_word[31:24];
            end
            ADDR_STS_GAP:    prog_nxt.gap = write_word[GAP_W-1:0];
            ADDR_STS_OFFSET: prog_nxt.sts_offset = write_word[OFS_W-1:0];
            ADDR_FE_CFG: begin
              prog_nxt.dc_shift    = write_word[3:0];
              prog_nxt.blank_hold  = write_word[15:8];
              prog_nxt.drift_ratio = write_word[31:16];
            end
            ADDR_FP_CFG: begin
              prog_nxt.noise_factor = write_word[7:0];
              prog_nxt.peak_frac    = write_word[15:8];
              prog_nxt.quantile     = write_word[21:16];
              prog_nxt.run_len      = write_word[26:24];
            end
            ADDR_FP_CONS: begin
              prog_nxt.cons_taps = write_word[7:0];
              prog_nxt.cons_pow  = write_word[15:8];
              prog_nxt.rel_frac  = write_word[23:16];
              prog_nxt.cons_pre  = write_word[31:24];
            end
            ADDR_RX_TIMEOUT: prog_nxt.rx_timeout = write_word[23:0];
            ADDR_FP_EDGE:    prog_nxt.edge_curv = write_word[EDGE_CURV_W-1:0];
            ADDR_NBI_CFG: begin
              prog_nxt.nbi_en  = write_word[0];
              prog_nxt.nbi_thr = write_word[8+:NBI_THR_W];
              prog_nxt.nbi_mu  = write_word[16+:NBI_MU_W];
            end
            default: begin
              if (write_addr_r[11:5] == ADDR_PRE_CODE0[11:5]) begin
                prog_nxt.code[16*write_addr_r[4:2]+:16] = write_word;
              end else if (write_addr_r[11:4] == ADDR_SFD_PAT0[11:4]) begin
                prog_nxt.sfd_pat[16*write_addr_r[3:2]+:16] = write_word;
              end
            end
          endcase
        end
      endcase
    end
  end

  // events and counters
  // a preamble loss arrives as an sfd timeout with the loss flag, and is reported only as a loss
  assign sfd_to_only = i_sfd_timeout && !i_pre_loss;
  assign pre_loss    = i_sfd_timeout && i_pre_loss;

  always_comb begin
    evt_set                  = i_evt_set;
    evt_set[EVT_SFD_TIMEOUT] = i_evt_set[EVT_SFD_TIMEOUT] && !i_pre_loss;
    evt_set[EVT_PRE_LOSS]    = pre_loss;
  end

  always_comb begin
    events_nxt = events_r;
    if (write_go && write_addr_r == ADDR_EVENTS) begin
      events_nxt = events_r & ~(i_pwdata[EVT_W-1:0] & byte_mask[EVT_W-1:0]);
    end
    events_nxt = events_nxt | evt_set;
  end

  always_comb begin
    cnt_false_det_nxt = cnt_false_det_r;
    if (write_go && write_addr_r == ADDR_CNT_FALSE_DET) begin
      cnt_false_det_nxt = '0;
    end
    if (i_false_det && cnt_false_det_nxt != '1) begin
      cnt_false_det_nxt = cnt_false_det_nxt + 1'b1;
    end
  end

  always_comb begin
    cnt_sfd_to_nxt = cnt_sfd_to_r;
    if (write_go && write_addr_r == ADDR_CNT_SFD_TO) begin
      cnt_sfd_to_nxt = '0;
    end
    if (sfd_to_only && cnt_sfd_to_nxt != '1) begin
      cnt_sfd_to_nxt = cnt_sfd_to_nxt + 1'b1;
    end
  end

  always_comb begin
    cnt_pre_loss_nxt = cnt_pre_loss_r;
    if (write_go && write_addr_r == ADDR_CNT_PRE_LOSS) begin
      cnt_pre_loss_nxt = '0;
    end
    if (pre_loss && cnt_pre_loss_nxt != '1) begin
      cnt_pre_loss_nxt = cnt_pre_loss_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prog_r          <= CFG_RESET;
      events_r        <= '0;
      irq_en_r        <= '0;
      cnt_false_det_r <= '0;
      cnt_sfd_to_r    <= '0;
      cnt_pre_loss_r  <= '0;
      cir_mem_r       <= CIR_MEM_PRE;
      cir_page_r      <= '0;
      cir_field_r     <= '0;
    end else begin
      prog_r          <= prog_nxt;
      events_r        <= events_nxt;
      irq_en_r        <= irq_en_nxt;
      cnt_false_det_r <= cnt_false_det_nxt;
      cnt_sfd_to_r    <= cnt_sfd_to_nxt;
      cnt_pre_loss_r  <= cnt_pre_loss_nxt;
      cir_mem_r       <= cir_mem_nxt;
      cir_page_r      <= cir_page_nxt;
      cir_field_r     <= cir_field_nxt;
    end
  end

  assign o_prog = prog_r;
  assign o_irq  = |(events_r & irq_en_r) && i_rst_n;

  // system time in whole chips; the high part takes a registered carry to keep the add short
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_lo_r      <= '0;
      tick_hi_r      <= '0;
      tick_lo_full_r <= 1'b0;
      systime_hi_r   <= '0;
    end else begin
      tick_lo_r      <= tick_lo_r + 1'b1;
      tick_hi_r      <= tick_hi_r + TICK_HI_W'(tick_lo_full_r);
      tick_lo_full_r <= tick_lo_r == TICK_LO_W'(2 ** TICK_LO_W - 2);
      if (setup && !i_pwrite && addr == ADDR_SYSTIME_LO) begin
        systime_hi_r <= o_systime[TS_W-1:32];
      end
    end
  end

  assign o_systime = {tick_hi_r, tick_lo_r, SUBCHIP_W'(0)};

`ifndef SYNTHESIS
  // a preamble loss is reported as a loss only
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pre_loss |-> !evt_set[EVT_SFD_TIMEOUT] && !sfd_to_only);

  // apb handshake
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && !o_pready |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable);

  // an access cut by a reset ends with an error and no write
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stray |=> o_pready && o_pslverr && o_prdata == '0 && !write_go);

  // cir window
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cir_rd.en |-> !i_busy);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cir_rd.en |=> !o_cir_rd.en);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) cir_go |-> ##(CIR_RD_LAT+1) o_pready);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) cir_go |=> !o_pready ##1 !o_pready);
`endif

endmodule
