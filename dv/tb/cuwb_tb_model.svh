import "DPI-C" context function int cuwb_model_run(input string dir, input longint t0);
import "DPI-C" function int unsigned cuwb_model_reg(input int addr);
import "DPI-C" function int unsigned cuwb_model_cir(input int mem, input int field, input int tap);
import "DPI-C" function int cuwb_model_sts_cir_known();
import "DPI-C" function int cuwb_model_events();
import "DPI-C" function string cuwb_model_error();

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
endclass
