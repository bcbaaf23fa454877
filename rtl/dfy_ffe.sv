// Feed-forward equalizer: TAPS-tap filter on the front-end samples with an
// anchored main tap and delayed sign-data LMS on every other tap.
module dfy_ffe
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS = FFE_TAPS
) (
    input logic               clk,
    input logic               rst_n,
          dfy_sample_if.ffe   sample,
          dfy_eq_if.src       eq,
          dfy_err_if.sink     err,
          dfy_loop_if.unit    loop,
          dfy_cfg_if.ffe_unit cfg
);

  logic signed [FFE_COEF_W-1:0] coef[TAPS];

  dfy_ffe_filter #(
      .TAPS(TAPS)
  ) u_filter (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_valid(sample.valid),
      .sample_data (sample.data),
      .coef        (coef),
      .eq_valid    (eq.valid),
      .eq_data     (eq.data)
  );

  dfy_ffe_adapt #(
      .TAPS(TAPS)
  ) u_adapt (
      .clk         (clk),
      .rst_n       (rst_n),
      .sample_valid(sample.valid),
      .sample_data (sample.data),
      .err         (err),
      .loop        (loop),
      .ffe_cfg     (cfg.ffe),
      .coef        (coef)
  );

endmodule
