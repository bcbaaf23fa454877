// Sample, error-bus and summary files
module dfy_recorder
  import dfy_pkg::*;
  import dfy_tb_pkg::*;
(
    input logic                    clk,
    input logic signed [ADC_W-1:0] adc_data,
    input sym_t                    tx_symbol,
    input real                     adc_echo,
    input logic                    err_valid,
    input sym_t                    err_decision,
    input logic signed [  Z_W-1:0] err_slicer_in,
    input logic signed [ERR_W-1:0] err_error
);

  string folder = "";
  bit running = 1'b0;
  int fd_adc = 0;
  int fd_err = 0;
  int level = SLICER_LEVEL_DEF;

  longint adc_lines = 0;
  longint err_lines = 0;
  real signal_energy = 0.0;
  real error_energy = 0.0;
  longint large_errors = 0;

  string summary_keys[$];
  string summary_values[$];

  task automatic start(input string out_folder, input int slicer_level);
    folder = out_folder;
    level  = slicer_level;
    fd_adc = $fopen({folder, "adc.txt"}, "w");
    fd_err = $fopen({folder, "err.txt"}, "w");
    if (fd_adc == 0 || fd_err == 0)
      fail($sformatf("cannot write adc.txt or err.txt in %s", folder));
    adc_lines = 0;
    err_lines = 0;
    signal_energy = 0.0;
    error_energy = 0.0;
    large_errors = 0;
    running = 1'b1;
  endtask

  task automatic stop();
    running = 1'b0;
    if (fd_adc != 0) $fclose(fd_adc);
    if (fd_err != 0) $fclose(fd_err);
    fd_adc = 0;
    fd_err = 0;
  endtask

  function automatic real snr_db();
    if (error_energy <= 0.0 || signal_energy <= 0.0) return 99.0;
    return 10.0 * $log10(signal_energy / error_energy);
  endfunction

  function automatic void note(input string key, input string value);
    summary_keys.push_back(key);
    summary_values.push_back(value);
  endfunction

  task automatic write_summary();
    int fd;
    fd = $fopen({folder, "summary.txt"}, "w");
    if (fd == 0) fail($sformatf("cannot write summary.txt in %s", folder));
    foreach (summary_keys[i]) $fdisplay(fd, "%s %s", summary_keys[i], summary_values[i]);
    $fclose(fd);
  endtask

  // Values seen at an edge are the ones held during the cycle that ends there
  always @(posedge clk) begin
    if (running) begin
      $fdisplay(fd_adc, "%0d %0d %.6f", adc_data, from_sym(tx_symbol), adc_echo);
      adc_lines++;
      if (err_valid) begin
        $fdisplay(fd_err, "%0d %0d %0d", err_slicer_in, from_sym(err_decision), err_error);
        err_lines++;
        signal_energy += real'(level * level * (from_sym(err_decision) != 0 ? 1 : 0));
        error_energy += real'(err_error) * real'(err_error);
      end
    end
  end

endmodule
