// Scenario written by the model: operating point and ideal coefficients
bit scenario_master = 1'b1;
int scenario_pi_code = 0;
real scenario_fe_offset_ui = 0.0;
real scenario_ppm = 0.0;
int scenario_agc_gain = AGC_GAIN_INIT_DEF;
int scenario_agc_blind_gain = AGC_GAIN_INIT_DEF;
int scenario_main_pos = FFE_MAIN_POS_DEF;
int scenario_main_value = FFE_MAIN_VALUE_DEF;
int scenario_level = SLICER_LEVEL_DEF;
int scenario_bulk = EC_BULK_DEF;
int scenario_ofs_mode = 0;
int scenario_gear = GEAR_COUNT - 1;
real scenario_lock_phase = -1.0;
logic [31:0] scenario_ec[EC_TAPS];
logic [31:0] scenario_ffe[FFE_TAPS];
logic [31:0] scenario_dfe[DFE_TAPS];

task automatic read_words(input string line, input int count, output logic [31:0] words[]);
  int value;
  int position = 0;
  int start;
  words = new[count];
  while (position < line.len() && line[position] != " ") position++;
  for (int k = 0; k < count; k++) begin
    while (position < line.len() && (line[position] == " " || line[position] == "\t")) position++;
    start = position;
    while (position < line.len() && line[position] != " " && line[position] != "\n") position++;
    if (start == position)
      fail($sformatf("scenario line has %0d of %0d words: %s", k, count, line));
    value = line.substr(start, position - 1).atoi();
    words[k] = 32'(value);
  end
endtask

task automatic read_scenario(input string path);
  int fd;
  string line;
  string key;
  string value;
  logic [31:0] words[];

  fd = $fopen(path, "r");
  if (fd == 0) fail($sformatf("cannot open scenario %s", path));
  foreach (scenario_ec[k]) scenario_ec[k] = '0;
  foreach (scenario_ffe[k]) scenario_ffe[k] = '0;
  foreach (scenario_dfe[k]) scenario_dfe[k] = '0;
  while ($fgets(
      line, fd
  ) > 0) begin
    if (line.len() == 0 || line[0] == "#") continue;
    if ($sscanf(line, "%s %s", key, value) < 2) continue;
    case (key)
      "role": scenario_master = (value == "master");
      "pi_code": scenario_pi_code = value.atoi();
      "fe_offset_ui": scenario_fe_offset_ui = value.atoreal();
      "ppm": scenario_ppm = value.atoreal();
      "agc_gain": scenario_agc_gain = value.atoi();
      "agc_blind_gain": scenario_agc_blind_gain = value.atoi();
      "ffe_main_pos": scenario_main_pos = value.atoi();
      "ffe_main_value": scenario_main_value = value.atoi();
      "slicer_level": scenario_level = value.atoi();
      "bulk_delay": scenario_bulk = value.atoi();
      "ofs_mode": scenario_ofs_mode = value.atoi();
      "gear": scenario_gear = value.atoi();
      "lock_phase": scenario_lock_phase = value.atoreal();
      "ec": begin
        read_words(line, EC_TAPS, words);
        foreach (scenario_ec[k]) scenario_ec[k] = words[k];
      end
      "ffe": begin
        read_words(line, FFE_TAPS, words);
        foreach (scenario_ffe[k]) scenario_ffe[k] = words[k];
      end
      "dfe": begin
        read_words(line, DFE_TAPS, words);
        foreach (scenario_dfe[k]) scenario_dfe[k] = words[k];
      end
      default: ;
    endcase
  end
  $fclose(fd);
  void'($value$plusargs("gear=%d", scenario_gear));
endtask

// Line model and PHY control from the scenario, both transmitters running
task automatic scenario_line(input string test_label);
  if (profile_path.len() == 0 || scenario_path.len() == 0)
    fail($sformatf("%s needs +profile= and +scenario=", test_label));
  read_scenario(scenario_path);
  u_line.load_profile(profile_path);
  role_master = scenario_master;
  u_line.fe_offset_ui = scenario_fe_offset_ui;
  u_line.ppm = scenario_ppm;
  u_phy.free_run(1'b1, 1'b1);
endtask

// Operating point and ideal coefficients through APB, every loop held
task automatic configure_manual(input bit offset_adapts, input loop_mode_e timing_mode = MODE_HOLD);
  loop_mode_e modes[NUM_LOOPS];
  logic [31:0] word;

  foreach (modes[k]) modes[k] = MODE_HOLD;
  if (offset_adapts) modes[LOOP_OFS] = MODE_TRACK;
  modes[LOOP_TR] = timing_mode;

  // ENABLE stays set: with it low the sequencer sits in IDLE instead of MANUAL
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE)));
  apb_write(REG_MANUAL_MODE, manual_word(modes, scenario_gear));

  // The sequencer trained in automatic mode from the end of reset until here (a master trains its
  // baseline wander on the echo residual), so a soft reset clears every loop state before loading.
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE) | (1 << CTRL_SOFT_RESET)));
  apb_write(REG_CTRL, 32'((1 << CTRL_MANUAL) | (1 << CTRL_ENABLE)));
  apb_write(REG_FORCE_AGC, force_agc_word(1'b1, scenario_agc_gain));
  // Forced in the slave too: the walk from the reset code shifts the rotated clock by the
  // same phase that the scenario gives the master's sampling instant.
  apb_write(REG_FORCE_PI, force_pi_word(1'b1, scenario_pi_code));

  apb_read(REG_EC_CFG, word);
  apb_write(REG_EC_CFG, bulk_delay_field(word, scenario_bulk));
  apb_write(REG_FFE_CFG, ffe_cfg_word(scenario_main_pos, scenario_main_value));
  apb_read(REG_DFE_CFG, word);
  apb_write(REG_DFE_CFG, slicer_level_field(word, scenario_level));

  for (int k = 0; k < EC_TAPS; k++) apb_write(REG_EC_COEF_BASE + 12'(4 * k), scenario_ec[k]);
  for (int k = 0; k < FFE_TAPS; k++) apb_write(REG_FFE_COEF_BASE + 12'(4 * k), scenario_ffe[k]);
  for (int k = 0; k < DFE_TAPS; k++) apb_write(REG_DFE_COEF_BASE + 12'(4 * k), scenario_dfe[k]);
endtask

// Manual gears 0 up to the scenario's gear, as the sequencer would step them
// The first gears pull the loops in quickly. A low-gain gear started cold can slip cycles on fixed
// coefficients and let the timing integrator run away.
task automatic step_gears(input loop_mode_e modes[NUM_LOOPS], input int dwell[GEAR_COUNT]);
  for (int gear_index = 0; gear_index < scenario_gear; gear_index++) begin
    apb_write(REG_MANUAL_MODE, manual_word(modes, gear_index));
    wait_cycles(dwell[gear_index]);
  end
  apb_write(REG_MANUAL_MODE, manual_word(modes, scenario_gear));
endtask
