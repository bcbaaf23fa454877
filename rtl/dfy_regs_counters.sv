// Saturating event counters and their clear register
module dfy_regs_counters
  import dfy_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [REG_WORD_W-1:0] word,
    input  logic                  write_strobe,
    input  logic [   NUM_CNT-1:0] wdata,
    input  logic [   NUM_CNT-1:0] events,
    output logic                  hit,
    output logic                  writable,
    output logic [APB_DATA_W-1:0] rdata,
    output logic                  saturated
);

  localparam logic [CNT_W-1:0] CountMax = '1;
  localparam int unsigned IndexW = $clog2(NUM_CNT);
  localparam logic [REG_WORD_W-1:0] FirstWord = reg_word(REG_CNT_BASE);
  localparam logic [REG_WORD_W-1:0] LastWord = FirstWord + REG_WORD_W'(NUM_CNT - 1);

  logic [NUM_CNT-1:0][CNT_W-1:0] counts;
  logic [NUM_CNT-1:0] clear;
  logic count_hit;
  logic [IndexW-1:0] count_index;
  logic [NUM_CNT-1:0] reaching_max;

  assign count_hit = word >= FirstWord && word <= LastWord;
  assign count_index = IndexW'(word - FirstWord);
  assign clear = (write_strobe && word == reg_word(REG_CNT_CLEAR)) ? wdata : '0;

  // Count, hold at the maximum. A clear in the same cycle as an event wins.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counts <= '0;
    end else begin
      for (int i = 0; i < NUM_CNT; i++) begin
        if (clear[i]) begin
          counts[i] <= '0;
        end else if (events[i] && counts[i] != CountMax) begin
          counts[i] <= counts[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_CNT; i++) begin
      reaching_max[i] = events[i] && !clear[i] && counts[i] == CountMax - 1'b1;
    end
  end

  assign saturated = |reaching_max;

  // Counters read only, the clear register reads as zero
  always_comb begin
    hit = count_hit || word == reg_word(REG_CNT_CLEAR);
    writable = word == reg_word(REG_CNT_CLEAR);
    rdata = '0;
    if (count_hit) begin
      rdata[CNT_W-1:0] = counts[count_index];
    end
  end

endmodule
