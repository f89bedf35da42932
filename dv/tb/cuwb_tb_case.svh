class tb_case;
  string name;
  string case_file;
  string stim_dir;
  int unsigned seed;

  // testbench knobs from the case file
  int sts_stall_pct = 30;
  int idle_noise = 3;
  int fp_check = 1;
  int reset_at_chip = 0;
  string first_packet = "";
  int error_at_chip = 0;
  int error_beats = 0;
  int error_rx_timeout = 0;
  int write_during_packet = 0;
  int reg_check = 0;
  int expect_no_fp = 0;
  int expect_inconsistent = 0;
  int expect_pre_none = -1;
  int expect_pre_loss = -1;
  int expect_confirm = 1;
  int random = 0;
  int apb_idle_max = 0;
  string steps[$];
  string cir_dump = "";
  string reg_dump = "";

  int unsigned reg_addr[$];
  int unsigned reg_data[$];
  byte adc_i0[$];
  byte adc_q0[$];
  byte adc_i1[$];
  byte adc_q1[$];
  bit adc_sat[$];
  byte unsigned adc_gain[$];
  int unsigned sts_data[$];
  bit sts_last[$];
  string truth[string];

  local function int open_input(string path);
    int fd = $fopen(path, "r");
    if (fd == 0) $display("ERROR cannot open %s", path);
    return fd;
  endfunction

  function bit load();
    int fd;
    string line;
    string key;
    string value;
    int unsigned addr;
    int unsigned data;
    int i0, q0, i1, q1, sat, gain;

    // knobs
    fd = open_input(case_file);
    if (fd == 0) return 0;
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "%s %s", key, value) != 2) continue;
      if (key == "sts_stall_pct") sts_stall_pct = value.atoi();
      if (key == "idle_noise") idle_noise = value.atoi();
      if (key == "fp_check") fp_check = value.atoi();
      if (key == "reset_at_chip") reset_at_chip = value.atoi();
      if (key == "first_packet") first_packet = value;
      if (key == "error_at_chip") error_at_chip = value.atoi();
      if (key == "error_beats") error_beats = value.atoi();
      if (key == "error_rx_timeout") error_rx_timeout = value.atoi();
      if (key == "write_during_packet") write_during_packet = value.atoi();
      if (key == "reg_check") reg_check = value.atoi();
      if (key == "expect_no_fp") expect_no_fp = value.atoi();
      if (key == "expect_inconsistent") expect_inconsistent = value.atoi();
      if (key == "expect_pre_none") expect_pre_none = value.atoi();
      if (key == "expect_pre_loss") expect_pre_loss = value.atoi();
      if (key == "expect_confirm") expect_confirm = value.atoi();
      if (key == "random") random = value.atoi();
      if (key == "apb_idle_max") apb_idle_max = value.atoi();
      if (key == "steps") split(value, ",", steps);
    end
    $fclose(fd);

    // register writes
    fd = open_input({stim_dir, "/regs.txt"});
    if (fd == 0) return 0;
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "%h %h", addr, data) != 2) continue;
      reg_addr.push_back(addr);
      reg_data.push_back(data);
    end
    $fclose(fd);

    // adc pairs
    fd = open_input({stim_dir, "/adc.txt"});
    if (fd == 0) return 0;
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "%d %d %d %d %d %d", i0, q0, i1, q1, sat, gain) != 6) continue;
      adc_i0.push_back(byte'(i0));
      adc_q0.push_back(byte'(q0));
      adc_i1.push_back(byte'(i1));
      adc_q1.push_back(byte'(q1));
      adc_sat.push_back(sat != 0);
      adc_gain.push_back(byte'(gain));
    end
    $fclose(fd);

    // polarity beats
    fd = open_input({stim_dir, "/sts.txt"});
    if (fd == 0) return 0;
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "%h %d", data, i0) != 2) continue;
      sts_data.push_back(data);
      sts_last.push_back(i0 != 0);
    end
    $fclose(fd);

    // truth
    fd = open_input({stim_dir, "/truth.txt"});
    if (fd == 0) return 0;
    while ($fgets(line, fd) != 0) begin
      if ($sscanf(line, "%s %s", key, value) == 2) truth[key] = value;
    end
    $fclose(fd);

    if (adc_i0.size() == 0 || sts_data.size() == 0 || reg_addr.size() == 0) begin
      $display("ERROR empty stimulus in %s", stim_dir);
      return 0;
    end
    return 1;
  endfunction

  function int unsigned programmed(logic [11:0] addr, int unsigned fallback);
    int unsigned data = fallback;
    foreach (reg_addr[i]) if (reg_addr[i][11:0] == addr) data = reg_data[i];
    return data;
  endfunction

  function real truth_real(string key);
    if (!truth.exists(key)) return 0.0;
    return truth[key].atoreal();
  endfunction

  function longint truth_int(string key);
    if (!truth.exists(key)) return 0;
    return longint'(truth[key].atoi());
  endfunction
endclass
