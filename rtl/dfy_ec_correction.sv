// Slip correction at the echo filter output. Every partial sum in flight carries the parity of
// the slip count at its creation, and it moves with the chain. Slips less than 128 cycles apart
// alternate in direction, so a sum whose parity differs from the present one was made one tap
// away, and all its wrong terms fall on the one symbol at lag 79 or 80. We correct it from tap
// 79 as the forward slips and the last backward slip saw it.
module dfy_ec_correction
  import dfy_pkg::*;
#(
    parameter int unsigned TAPS  = EC_TAPS,
    parameter int unsigned FIX_W = EC_CHAIN_W + 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         shift_fwd,
    input  logic                         shift_bwd,
    input  logic                         coef_event,
    input  logic signed [ EC_COEF_W-1:0] last_tap,
    input  logic signed [EC_CHAIN_W-1:0] last_round_next,
    input  sym_t                         symbol_inner,
    input  sym_t                         symbol_outer,
    output logic signed [     FIX_W-1:0] correction
);

  localparam int unsigned COUNT_W = $clog2(TAPS + 1);
  localparam logic [COUNT_W-1:0] Window = COUNT_W'(TAPS - 1);

  if (TAPS < 4) begin : g_taps_check
    $error("dfy_ec_correction needs at least four taps");
  end

  function automatic logic signed [FIX_W-1:0] times(input logic signed [EC_CHAIN_W-1:0] value,
                                                    input sym_t symbol);
    case (symbol)
      SYM_POS: return FIX_W'(value);
      SYM_NEG: return -FIX_W'(value);
      default: return '0;
    endcase
  endfunction

  // Slip parity and the creation parity of each partial sum, moved like the chain registers
  logic parity_q;
  logic forward_last_q;
  logic tag_q[1:TAPS-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
      forward_last_q <= 1'b0;
    end else if (shift_fwd || shift_bwd) begin
      parity_q <= !parity_q;
      forward_last_q <= shift_fwd;
    end
  end

  for (genvar k = 1; k < TAPS; k++) begin : g_tag
    logic from_above;
    logic from_two_above;

    if (k == TAPS - 1) begin : g_tail
      assign from_above = parity_q;
    end else begin : g_body
      assign from_above = tag_q[k+1];
    end

    if (k >= TAPS - 2) begin : g_tail2
      assign from_two_above = parity_q;
    end else begin : g_body2
      assign from_two_above = tag_q[k+2];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tag_q[k] <= 1'b0;
      end else if (shift_fwd) begin
        tag_q[k] <= tag_q[k];
      end else if (shift_bwd) begin
        tag_q[k] <= from_two_above;
      end else begin
        tag_q[k] <= from_above;
      end
    end
  end

  // Head windows. A forward slip with no window open opens the first one, whose sums hold tap 79
  // as that slip saw it. A forward slip after a force, restart or leak step opens the second one
  // for the sums made since the first window's slip, or renews it, because tap 79 or g may have
  // changed and those sums hold the new value. The first window is never reopened while it lasts,
  // so the oldest sums keep their own tap 79, and the second takes its place when it closes.
  logic [COUNT_W-1:0] head_count_q;
  logic [COUNT_W-1:0] second_count_q;
  logic [COUNT_W-1:0] head_count_next;
  logic [COUNT_W-1:0] second_count_next;
  logic signed [EC_CHAIN_W-1:0] head_coef_q;
  logic signed [EC_CHAIN_W-1:0] second_coef_q;
  logic signed [EC_CHAIN_W-1:0] last_tap_round;
  logic head_active;
  logic jumped_q;

  assign last_tap_round = ec_chain_round(last_tap);
  assign head_active = head_count_q != '0;

  function automatic logic [COUNT_W-1:0] count_down(input logic [COUNT_W-1:0] count,
                                                    input logic backward);
    if (backward) begin
      return (count > COUNT_W'(2)) ? count - COUNT_W'(2) : '0;
    end
    return (count != '0) ? count - 1'b1 : '0;
  endfunction

  assign head_count_next   = count_down(head_count_q, shift_bwd);
  assign second_count_next = count_down(second_count_q, shift_bwd);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jumped_q <= 1'b0;
    end else if (shift_fwd) begin
      jumped_q <= coef_event;
    end else if (coef_event) begin
      jumped_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_count_q   <= '0;
      head_coef_q    <= '0;
      second_count_q <= '0;
      second_coef_q  <= '0;
    end else if (shift_fwd) begin
      if (!head_active) begin
        head_count_q <= Window;
        head_coef_q  <= last_tap_round;
      end else if (jumped_q) begin
        second_count_q <= Window;
        second_coef_q  <= last_tap_round;
      end
    end else if (head_count_next == '0) begin
      head_count_q   <= second_count_next;
      head_coef_q    <= second_coef_q;
      second_count_q <= '0;
    end else begin
      head_count_q   <= head_count_next;
      second_count_q <= second_count_next;
    end
  end

  // Tap 79 before the last forward slip, and the new tap 79 of the last backward slip. The new tap
  // arrives rounded already, because rounding it here would put a second adder behind g's update.
  logic signed [EC_CHAIN_W-1:0] fore_coef_q;
  logic signed [EC_CHAIN_W-1:0] back_coef_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fore_coef_q <= '0;
      back_coef_q <= '0;
    end else if (shift_fwd) begin
      fore_coef_q <= last_tap_round;
    end else if (shift_bwd) begin
      back_coef_q <= last_round_next;
    end
  end

  // Correction of the sum at the output. After a forward slip a moved sum still holds the tap 79
  // it was made with, at lag 80. After a backward slip a moved sum lacks the new tap 79, and an
  // unmoved sum from before the head slip holds the head term where the new tap 79 belongs.
  logic moved;
  logic use_main;
  logic use_head;
  sym_t symbol;
  sym_t main_symbol;
  logic signed [EC_CHAIN_W-1:0] main_coef;
  logic signed [FIX_W-1:0] main_term;
  logic signed [FIX_W-1:0] head_term;

  assign moved = tag_q[1] != parity_q;
  assign symbol = forward_last_q ? symbol_outer : symbol_inner;
  assign main_symbol = {symbol[1] ^ (forward_last_q && symbol[0]), symbol[0]};
  assign use_main = moved || (!forward_last_q && head_active);
  assign use_head = !forward_last_q && !moved && head_active;
  assign main_coef = !forward_last_q ? back_coef_q : head_active ? head_coef_q : fore_coef_q;
  assign main_term = use_main ? times(main_coef, main_symbol) : '0;
  assign head_term = use_head ? times(head_coef_q, symbol) : '0;
  assign correction = main_term - head_term;

endmodule
