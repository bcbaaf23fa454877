// PCS-side decision checker
module dfy_pcs_monitor
  import dfy_pkg::*;
  import dfy_tb_pkg::*;
#(
    parameter int SEARCH_WINDOW = 512,
    parameter int LAG_MIN = -320,
    parameter int LAG_MAX = 16,
    parameter int TRACK_WINDOW = 64
) (
    input logic clk,
    input logic rst_n,
    input sym_t rx_symbol,
    input logic rx_valid
);

  // Far-end symbols by absolute index, received symbols by position since start()
  int far_symbols[$];
  int rx_symbols[$];

  bit running = 1'b0;
  longint far_start = 0;
  bit aligned = 1'b0;
  int lag = 0;
  longint checked = 0;
  longint errors = 0;
  longint realigns = 0;
  int recent_errors[$];
  int recent_sum = 0;

  function automatic void add_far(input int symbol);
    far_symbols.push_back(symbol);
  endfunction

  task automatic start();
    rx_symbols.delete();
    far_start = far_symbols.size();
    aligned = 1'b0;
    checked = 0;
    errors = 0;
    realigns = 0;
    recent_errors.delete();
    recent_sum = 0;
    running = 1'b1;
  endtask

  task automatic stop();
    running = 1'b0;
  endtask

  // Received symbol n is far-end symbol far_start + n + lag
  function automatic int expected_at(input longint n, input int candidate);
    longint index = far_start + n + longint'(candidate);
    int position;
    if (index < 0 || index >= longint'(far_symbols.size())) return 2;
    position = int'(index);
    return far_symbols[position];
  endfunction

  function automatic int received_at(input longint n);
    int position = int'(n);
    return rx_symbols[position];
  endfunction

  function automatic bit search(input longint first);
    int best_lag = 0;
    int best_hits = -1;
    int hits;
    for (int candidate = LAG_MIN; candidate <= LAG_MAX; candidate++) begin
      hits = 0;
      for (longint n = first; n < first + SEARCH_WINDOW; n++)
      if (expected_at(n, candidate) == received_at(n)) hits++;
      if (hits > best_hits) begin
        best_hits = hits;
        best_lag  = candidate;
      end
    end
    lag = best_lag;
    return best_hits * 10 >= SEARCH_WINDOW * 9;
  endfunction

  function automatic void check_one(input longint n);
    int wrong = (expected_at(n, lag) != received_at(n)) ? 1 : 0;
    checked++;
    errors += wrong;
    recent_errors.push_back(wrong);
    recent_sum += wrong;
    if (recent_errors.size() > TRACK_WINDOW) recent_sum -= recent_errors.pop_front();
  endfunction

  // Alignment and tracking
  // After the first window we only look again when half of a tracking window is wrong,
  // because isolated errors must be counted, not absorbed by a new lag.
  always @(posedge clk) begin
    if (running && rst_n && rx_valid) begin
      rx_symbols.push_back(from_sym(rx_symbol));
      if (!aligned && rx_symbols.size() == SEARCH_WINDOW) begin
        aligned = search(0);
        for (longint n = 0; n < SEARCH_WINDOW; n++) check_one(n);
      end else if (aligned) begin
        check_one(rx_symbols.size() - 1);
        if (recent_sum * 2 > TRACK_WINDOW && rx_symbols.size() > SEARCH_WINDOW + TRACK_WINDOW) begin
          if (search(rx_symbols.size() - SEARCH_WINDOW)) realigns++;
          recent_errors.delete();
          recent_sum = 0;
        end
      end
    end
  end

  task automatic write_files(input string folder);
    int fd_rx;
    int fd_far;
    fd_rx  = $fopen({folder, "rx.txt"}, "w");
    fd_far = $fopen({folder, "far.txt"}, "w");
    if (fd_rx == 0 || fd_far == 0) fail($sformatf("cannot write rx.txt or far.txt in %s", folder));
    foreach (rx_symbols[n]) begin
      $fdisplay(fd_rx, "%0d", rx_symbols[n]);
      $fdisplay(fd_far, "%0d", expected_at(n, lag));
    end
    $fclose(fd_rx);
    $fclose(fd_far);
  endtask

endmodule
