// Far-end transmitter, cable, hybrid, crosstalk, AFE and ADC
module dfy_line_model
  import dfy_pkg::*;
  import dfy_tb_pkg::*;
#(
    parameter int unsigned TICKS_PER_UI = 128
) (
    input  logic                    clk,
    input  logic                    role_master,
    input  logic                    far_enable,
    input  logic        [ PI_W-1:0] pi_code,
    input  sym_t                    tx_symbol,
    input  longint                  edge_tick,
    output logic signed [ADC_W-1:0] adc_data,
    output real                     adc_echo
);

  localparam int unsigned TxRing = 1024;
  localparam int unsigned FarRing = 65536;
  localparam real TwoPi = 6.283185307179586;

  // Profile
  string profile_name = "";
  real fe_resp[];
  real echo_resp[];
  int fe_points = 0;
  int echo_points = 0;
  real hp_corner_hz = 0.0;
  real adc_offset = 0.0;
  real noise_rms = 0.0;
  real xtalk_rms = 0.0;
  real xtalk_pole = 0.0;
  real hp_alpha = 0.0;

  // Far-end transmitter
  real fe_offset_ui = 0.0;
  real ppm = 0.0;
  int far_run_length = 0;
  longint unsigned far_seed;
  longint far_count = 0;
  int far_history[FarRing];
  real far_launch[FarRing];
  int run_left = 0;
  int run_symbol = 1;

  // Far end that follows the master's code, as a drifting round trip would, so that its
  // sampling phase stays where the scenario put it while the code moves
  bit far_follows_code = 1'b0;
  longint far_drift_ticks = 0;
  logic [PI_W-1:0] drift_code = '0;

  // Round-trip delay that moves on its own: a steady drift in ticks per symbol, a sinusoidal
  // wander and one-off steps, all added to the launch time of later far-end symbols
  real round_trip_ticks = 0.0;
  real round_trip_rate = 0.0;
  real wander_ticks = 0.0;
  real wander_period = 0.0;
  longint wander_start = 0;

  // Far-end symbol at the cursor of each sample, by sample index
  int fe_peak_tick = 0;
  longint cursor_far[TxRing];

  // Disturbances
  longint open_until = -1;
  longint burst_until = -1;
  real burst_rms = 0.0;
  real echo_gain = 1.0;
  int echo_shift = 0;

  // Noise sources
  longint unsigned noise_seed;
  longint unsigned xtalk_seed;
  real xtalk_state = 0.0;
  real lowpass_all = 0.0;
  real lowpass_echo = 0.0;

  // Local transmit history, indexed by cycle
  int tx_history[TxRing];
  longint tx_launch[TxRing];
  longint cycle = 0;
  longint previous_edge = 0;

  // Statistics
  longint clip_count = 0;
  longint sample_count = 0;
  longint long_runs = 0;

  // Sampling phase against the far-end grid, as a circular mean
  real phase_cos = 0.0;
  real phase_sin = 0.0;
  longint phase_count = 0;

  logic signed [ADC_W-1:0] pending_code = '0;
  real pending_echo = 0.0;

  function automatic real magnitude(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  task automatic load_profile(input string path);
    int fd;
    string line;
    string key;
    string value;
    int section = 0;
    int index = 0;
    int fe_len = 0;
    int echo_len = 0;
    real number;

    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open profile %s", path));
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      void'($sscanf(line, "%s", key));
      if (key.len() == 0) continue;

      // Response points
      if (section != 0 && (key[0] == "-" || key[0] == "+" || key[0] == "." ||
                           (key[0] >= "0" && key[0] <= "9"))) begin
        number = key.atoreal();
        if (section == 1 && index < fe_points) fe_resp[index] = number;
        else if (section == 2 && index < echo_points) echo_resp[index] = number;
        index++;
        continue;
      end

      if (key == "fe" || key == "echo") begin
        if (section == 0) begin
          fe_points = fe_len * TICKS_PER_UI;
          echo_points = echo_len * TICKS_PER_UI;
          fe_resp = new[fe_points + 1];
          echo_resp = new[echo_points + 1];
          foreach (fe_resp[i]) fe_resp[i] = 0.0;
          foreach (echo_resp[i]) echo_resp[i] = 0.0;
        end
        section = (key == "echo") ? 2 : 1;
        index   = 0;
        continue;
      end

      void'($sscanf(line, "%s %s", key, value));
      case (key)
        "name": profile_name = value;
        "hp_corner_hz": hp_corner_hz = value.atoreal();
        "adc_offset": adc_offset = value.atoreal();
        "noise_rms": noise_rms = value.atoreal();
        "xtalk_rms": xtalk_rms = value.atoreal();
        "xtalk_pole": xtalk_pole = value.atoreal();
        "fe_len": fe_len = value.atoi();
        "echo_len": echo_len = value.atoi();
        default: ;
      endcase
    end
    $fclose(fd);
    if (fe_points == 0 || echo_points == 0) fail($sformatf("profile %s has no responses", path));
    foreach (fe_resp[i])
      if (magnitude(fe_resp[i]) > magnitude(fe_resp[fe_peak_tick])) fe_peak_tick = i;
    // +hp_corner_hz moves the coupling corner off the profile's
    void'($value$plusargs("hp_corner_hz=%f", hp_corner_hz));
    hp_alpha = 1.0 - $exp(-TwoPi * hp_corner_hz * 15.0e-9);
  endtask

  task automatic set_seed(input int unsigned seed);
    far_seed   = 64'h5DEE_CE66_0000_0000 ^ longint'(seed);
    noise_seed = 64'h0BAD_5EED_0000_0000 ^ longint'(seed);
    xtalk_seed = 64'h0C0F_FEE0_0000_0000 ^ longint'(seed);
  endtask

  task automatic clear_phase();
    phase_cos   = 0.0;
    phase_sin   = 0.0;
    phase_count = 0;
  endtask

  // Mean phase in ticks (0 to 127) and its spread (circular standard deviation)
  function automatic real phase_mean();
    real angle = $atan2(phase_sin, phase_cos);
    if (angle < 0.0) angle += TwoPi;
    return angle * TICKS_PER_UI / TwoPi;
  endfunction

  function automatic real phase_spread();
    real length;
    if (phase_count == 0) return 0.0;
    length = $sqrt(phase_cos * phase_cos + phase_sin * phase_sin) / real'(phase_count);
    if (length >= 1.0) return 0.0;
    return $sqrt(-2.0 * $ln(length)) * TICKS_PER_UI / TwoPi;
  endfunction

  task automatic follow_code(input bit enable);
    far_follows_code = enable;
    drift_code = pi_code;
  endtask

  function automatic longint far_at_cursor(input longint sample);
    return cursor_far[int'(sample%longint'(TxRing))];
  endfunction

  // Drift of the far-end launch times in ticks per symbol; 1 ppm is 1.28e-4
  task automatic drift(input real ticks_per_symbol);
    round_trip_rate = ticks_per_symbol;
  endtask

  task automatic step_round_trip(input real ticks);
    round_trip_ticks += ticks;
  endtask

  task automatic wander(input real amplitude_ticks, input real period_symbols);
    wander_ticks  = amplitude_ticks;
    wander_period = period_symbols;
    wander_start  = cycle;
  endtask

  function automatic real round_trip();
    real value = round_trip_ticks;
    if (wander_period > 0.0)
      value += wander_ticks * $sin(TwoPi * real'(cycle - wander_start) / wander_period);
    return value;
  endfunction

  // New far-end crystal offset without moving the symbols already scheduled
  task automatic retime(input real new_ppm);
    real next_launch = fe_offset_ui * TICKS_PER_UI + real'(far_count) * far_period();
    ppm = new_ppm;
    fe_offset_ui = (next_launch - real'(far_count) * far_period()) / TICKS_PER_UI;
  endtask

  task automatic open_cable(input longint symbols);
    open_until = cycle + symbols;
  endtask

  task automatic interference(input longint symbols, input real rms);
    burst_until = cycle + symbols;
    burst_rms   = rms;
  endtask

  task automatic echo_path_step(input real gain, input int shift_ticks);
    echo_gain  = gain;
    echo_shift = shift_ticks;
  endtask

  function automatic int far_symbol(input longint index);
    int slot = int'(index % longint'(FarRing));
    return far_history[slot];
  endfunction

  function automatic int next_far_symbol();
    int symbol;
    longint unsigned bits;
    if (!far_enable) return 0;
    far_seed = step(far_seed);
    if (far_run_length == 0) begin
      symbol = ternary(far_seed);
      return symbol;
    end
    if (run_left == 0) begin
      run_left = far_run_length;
      if (far_run_length >= 64) long_runs++;
      bits = scramble(far_seed);
      run_symbol = bits[0] ? 1 : -1;
    end
    run_left--;
    return run_symbol;
  endfunction

  // Far-end symbol k is launched at theta + k * T_far, in ticks of T/128
  function automatic real far_period();
    return real'(TICKS_PER_UI) / (1.0 + ppm * 1.0e-6);
  endfunction

  function automatic real far_signal(input longint instant);
    real sum = 0.0;
    real period = far_period();
    real theta = fe_offset_ui * TICKS_PER_UI + real'(far_drift_ticks) + round_trip();
    real age;
    real nearest = real'(TICKS_PER_UI);
    int  slot;
    int  whole;
    real fraction;

    while (theta + real'(far_count) * period <= real'(instant)) begin
      slot = int'(far_count % longint'(FarRing));
      far_history[slot] = next_far_symbol();
      far_launch[slot] = theta + real'(far_count) * period;
      far_count++;
    end

    if (far_count > 0) begin
      slot = int'((far_count - 1) % longint'(FarRing));
      age  = real'(instant) - far_launch[slot];
      phase_cos += $cos(TwoPi * age / TICKS_PER_UI);
      phase_sin += $sin(TwoPi * age / TICKS_PER_UI);
      phase_count++;
    end

    for (longint k = far_count - 1; k >= 0 && k > far_count - longint'(FarRing); k--) begin
      slot = int'(k % longint'(FarRing));
      age  = real'(instant) - far_launch[slot];
      if (magnitude(age - real'(fe_peak_tick)) < nearest) begin
        nearest = magnitude(age - real'(fe_peak_tick));
        cursor_far[int'((cycle-1)%longint'(TxRing))] = k;
      end
      if (age >= real'(fe_points)) break;
      if (far_history[slot] == 0) continue;
      whole = int'($floor(age));
      fraction = age - real'(whole);
      sum += real'(far_history[slot]) * (fe_resp[whole] * (1.0 - fraction) + fe_resp[whole+1] * fraction);
    end
    return sum;
  endfunction

  function automatic real echo_signal(input longint instant, input longint newest);
    real sum = 0.0;
    int  slot;
    int  age;
    for (longint t = newest; t >= 0 && t > newest - longint'(TxRing); t--) begin
      slot = int'(t % longint'(TxRing));
      age  = int'(instant - tx_launch[slot]) + echo_shift;
      if (age >= echo_points) break;
      if (age < 0 || tx_history[slot] == 0) continue;
      sum += real'(tx_history[slot]) * echo_resp[age];
    end
    return sum * echo_gain;
  endfunction

  // One sample per clock
  // The sample of cycle j is built at edge j+1, where pi_code still shows its cycle-j value,
  // and it is driven at edge j+2.
  always @(posedge clk) begin
    longint instant;
    real far_part;
    real echo_part;
    real line;
    real volts;
    int code;
    int code_step;
    int slot;

    adc_data <= pending_code;
    adc_echo <= pending_echo;

    if (cycle > 0) begin
      slot = int'((cycle - 1) % longint'(TxRing));
      tx_history[slot] = from_sym(tx_symbol);
      tx_launch[slot] = edge_tick;
    end

    if (far_follows_code && role_master) begin
      code_step = int'(PI_W'(pi_code - drift_code));
      if (code_step >= TICKS_PER_UI / 2) code_step -= TICKS_PER_UI;
      far_drift_ticks += longint'(code_step);
    end
    drift_code = pi_code;
    round_trip_ticks += round_trip_rate;

    if (fe_points > 0 && cycle > 0) begin
      instant  = previous_edge + (role_master ? longint'(pi_code) : 0);
      far_part = far_signal(instant);
      if (cycle <= open_until) far_part = 0.0;
      echo_part = echo_signal(instant, cycle - 1);

      xtalk_seed = step(step(xtalk_seed));
      xtalk_state = xtalk_pole * xtalk_state +
          $sqrt(1.0 - xtalk_pole * xtalk_pole) * gaussian(xtalk_seed);
      line = far_part + echo_part + xtalk_rms * xtalk_state;
      noise_seed = step(step(noise_seed));
      if (cycle <= burst_until) line += burst_rms * gaussian(noise_seed);
      noise_seed = step(step(noise_seed));

      lowpass_all += hp_alpha * (line - lowpass_all);
      lowpass_echo += hp_alpha * (echo_part - lowpass_echo);
      volts = line - lowpass_all + adc_offset + noise_rms * gaussian(noise_seed);

      if (volts >= 1.0 || volts < -1.0) clip_count++;
      if (volts >= 1.0) volts = 511.0 / 512.0;
      if (volts < -1.0) volts = -1.0;
      code = int'(volts * 512.0);
      if (code > 511) code = 511;
      if (code < -512) code = -512;
      pending_code = ADC_W'(code);
      pending_echo = (echo_part - lowpass_echo) * 512.0;
      sample_count++;
    end else if (cycle > 0) begin
      noise_seed   = step(noise_seed);
      pending_code = ADC_W'(scramble(noise_seed));
      pending_echo = 0.0;
    end

    previous_edge = edge_tick;
    cycle++;
  end

endmodule
