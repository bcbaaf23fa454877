// Link partner and PHY control: transmitters and the training windows
module dfy_phy_ctrl
  import dfy_pkg::*;
  import dfy_tb_pkg::*;
#(
    parameter longint WINDOW1 = 30000,
    parameter longint WINDOW2 = 40000,
    parameter longint WINDOW3 = 30000,
    parameter longint RESTART_GAP = 64
) (
    input  logic clk,
    input  logic rst_n,
    input  logic role_master,
    input  logic link_ok,
    output sym_t tx_symbol,
    output logic far_enable
);

  typedef enum int {
    PHY_FREE,
    PHY_WINDOW1,
    PHY_WINDOW2,
    PHY_WINDOW3,
    PHY_WINDOW4,
    PHY_GAP
  } phy_state_e;

  phy_state_e state = PHY_FREE;
  longint window_length[4] = '{WINDOW1, WINDOW2, WINDOW3, 0};
  longint state_cycles = 0;
  longint restart_count = 0;
  longint window4_start = -1;
  longint window1_start = -1;
  longint window4_timeout = 0;
  longint restart_gap = RESTART_GAP;
  longint cycle = 0;
  bit was_up = 1'b0;

  // Start of every window 1 since the last start_training, restarts included
  longint schedule_starts[$];

  // Free mode: the test sets both transmitters itself
  bit local_on = 1'b1;
  bit far_on = 1'b1;
  int illegal_every = 0;
  longint unsigned tx_seed;

  bit master_tx;
  bit slave_tx;

  task automatic set_seed(input int unsigned seed);
    tx_seed = 64'h7A5E_0000_0000_0000 ^ longint'(seed);
  endtask

  task automatic start_training();
    state = PHY_WINDOW1;
    state_cycles = 0;
    was_up = 1'b0;
    window4_start = -1;
    window1_start = cycle;
    schedule_starts.delete();
    schedule_starts.push_back(cycle);
  endtask

  // Last schedule start at or before a cycle, -1 when there is none
  function automatic longint start_before(input longint limit);
    longint found = -1;
    foreach (schedule_starts[i]) if (schedule_starts[i] <= limit) found = schedule_starts[i];
    return found;
  endfunction

  // Window lengths at run time, and a restart when window 4 never brings the link up (0 waits forever)
  task automatic set_windows(input longint first, input longint second, input longint third,
                             input longint fourth_timeout);
    window_length[0] = first;
    window_length[1] = second;
    window_length[2] = third;
    window4_timeout  = fourth_timeout;
  endtask

  task automatic free_run(input bit local_enable, input bit far_enable_value);
    state = PHY_FREE;
    local_on = local_enable;
    far_on = far_enable_value;
  endtask

  // Window table: master TX on in 1, 3, 4; slave TX on in 2, 4
  always_comb begin
    case (state)
      PHY_WINDOW1, PHY_WINDOW3: begin
        master_tx = 1'b1;
        slave_tx  = 1'b0;
      end
      PHY_WINDOW2: begin
        master_tx = 1'b0;
        slave_tx  = 1'b1;
      end
      PHY_WINDOW4: begin
        master_tx = 1'b1;
        slave_tx  = 1'b1;
      end
      default: begin
        master_tx = 1'b0;
        slave_tx  = 1'b0;
      end
    endcase
  end

  // Far end forced silent (1) or always on (2) through the schedule, 0 follows the windows
  int far_override = 0;

  always_comb begin
    if (state == PHY_FREE) far_enable = far_on;
    else if (far_override == 1) far_enable = 1'b0;
    else if (far_override == 2) far_enable = 1'b1;
    else far_enable = role_master ? slave_tx : master_tx;
  end

  // Local transmitter
  always @(posedge clk) begin
    bit on;
    int value;
    on = (state == PHY_FREE) ? local_on : (role_master ? master_tx : slave_tx);
    tx_seed = step(tx_seed);
    value = on ? ternary(tx_seed) : 0;
    if (on && illegal_every > 0 && cycle % illegal_every == 0) tx_symbol <= SYM_ILLEGAL;
    else tx_symbol <= to_sym(value);
    cycle++;
  end

  // Window sequencing and restart after a loss
  always @(posedge clk) begin
    if (!rst_n) begin
      state_cycles <= 0;
    end else if (state != PHY_FREE) begin
      state_cycles <= state_cycles + 1;
      case (state)
        PHY_WINDOW1, PHY_WINDOW2, PHY_WINDOW3: begin
          if (state_cycles + 1 >= window_length[state-PHY_WINDOW1]) begin
            state <= phy_state_e'(state + 1);
            state_cycles <= 0;
            if (state == PHY_WINDOW3) window4_start <= cycle;
          end
        end
        PHY_WINDOW4: begin
          if (link_ok) was_up <= 1'b1;
          if ((was_up && !link_ok) ||
              (!was_up && !link_ok && window4_timeout > 0 && state_cycles + 1 >= window4_timeout)) begin
            state <= PHY_GAP;
            state_cycles <= 0;
            restart_count <= restart_count + 1;
          end
        end
        PHY_GAP: begin
          if (state_cycles + 1 >= restart_gap) begin
            state <= PHY_WINDOW1;
            state_cycles <= 0;
            was_up <= 1'b0;
            window1_start <= cycle;
            schedule_starts.push_back(cycle);
          end
        end
        default: ;
      endcase
    end
  end

endmodule
