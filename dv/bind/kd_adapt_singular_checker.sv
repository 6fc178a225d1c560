// A singularity window result only after a whole window of measured words.
module kd_adapt_singular_checker
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic measure_s10,
    input logic restart,
    input logic final_valid_s14
);

  localparam int WINDOW_WORDS = 64;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // WORDS SINCE RESTART
  // Counted where they enter, so a word still in the pipeline at a restart is dropped with it.
  int unsigned words_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q <= 0;
    end else if (restart) begin
      words_q <= 0;
    end else if (measure_s10 && words_q < WINDOW_WORDS) begin
      words_q <= words_q + 1;
    end
  end

  a_adapt_singular_window_full :
  assert property (final_valid_s14 |-> words_q >= WINDOW_WORDS);

endmodule

bind kd_adapt_singular kd_adapt_singular_checker u_kd_adapt_singular_checker (.*);
