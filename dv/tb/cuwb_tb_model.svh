import "DPI-C" context function int cuwb_model_run(input string dir, input longint t0);
import "DPI-C" context function int cuwb_model_run_abort(input string dir, input longint t0, input int abort_cycle);
import "DPI-C" function int unsigned cuwb_model_reg(input int addr);
import "DPI-C" function int unsigned cuwb_model_cir(input int mem, input int field, input int tap);
import "DPI-C" function int cuwb_model_sts_cir_known();
import "DPI-C" function int cuwb_model_pre_cir_known();
import "DPI-C" function int cuwb_model_events();
import "DPI-C" function int cuwb_model_trace_count(input int kind);
import "DPI-C" function longint cuwb_model_trace(input int kind, input int index, input int field);
import "DPI-C" function string cuwb_model_error();

localparam int TRACE_PULSE = 7;
localparam int TRACE_SCALAR = 10;
localparam int SCALAR_CONFIRM_CYCLE = 0;
localparam int SCALAR_MATCH_CYCLE = 3;
localparam int SCALAR_DONE_CYCLE = 9;
localparam int SCALAR_CONS_CAUSES = 17;

class cuwb_ref;
  tb_case tc;
  tb_scoreboard sb;
  bit ok;

  function new(tb_case tc, tb_scoreboard sb);
    this.tc = tc;
    this.sb = sb;
  endfunction

  // A model that cannot run fails the test, so it is counted as a mismatch.
  function void evaluate(longint t0);
    ok = cuwb_model_run(tc.stim_dir, t0) == 0;
    sb.check_bit("reference model ran", 1'b1, ok);
    if (!ok) $display("ERROR model: %s", cuwb_model_error());
  endfunction

  // abort_cycle is the setup cycle of the ABORT write, counted from cycle A
  function void evaluate_abort(longint t0, int abort_cycle);
    ok = cuwb_model_run_abort(tc.stim_dir, t0, abort_cycle) == 0;
    sb.check_bit("reference model ran with ABORT", 1'b1, ok);
    if (!ok) $display("ERROR model: %s", cuwb_model_error());
  endfunction

  function int unsigned reg_value(int addr);
    return cuwb_model_reg(addr);
  endfunction

  function int unsigned cir_word(bit mem, int field, int tap);
    return cuwb_model_cir(int'(mem), field, tap);
  endfunction

  function bit sts_cir_known();
    return cuwb_model_sts_cir_known() != 0;
  endfunction

  function int unsigned events();
    return unsigned'(cuwb_model_events());
  endfunction

  function longint scalar(int index);
    return cuwb_model_trace(TRACE_SCALAR, index, 0);
  endfunction

  function int pulse_count();
    return cuwb_model_trace_count(TRACE_PULSE);
  endfunction

  // field 0 is the cycle of consumption, 1 the segment
  function longint pulse(int index, int field);
    return cuwb_model_trace(TRACE_PULSE, index, field);
  endfunction
endclass
