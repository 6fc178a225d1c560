// Control of a known-symbol accumulation window, delayed to the summed data.
module kd_frame_window #(
    parameter int DELAY = 3  // clocks from the word flags to its sum, at least 2
) (
    input logic clk,
    input logic rst_n,

    input logic window_active,  // the word holds symbols of the window
    input logic window_first,
    input logic window_last,
    input logic window_clean,

    output logic window_add,      // add the sum of this word
    output logic window_restart,  // the sum starts from this word
    output logic window_done,     // one clock, the last word has been added
    output logic window_all_clean
);

  // FLAG PIPELINE
  logic [DELAY-1:0] active_pipe;
  logic [DELAY-1:0] first_pipe;
  logic [DELAY-1:0] last_pipe;
  logic [DELAY-1:0] clean_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_pipe <= '0;
      first_pipe  <= '0;
      last_pipe   <= '0;
      clean_pipe  <= '0;
    end else begin
      active_pipe <= {active_pipe[DELAY-2:0], window_active};
      first_pipe  <= {first_pipe[DELAY-2:0], window_first};
      last_pipe   <= {last_pipe[DELAY-2:0], window_last};
      clean_pipe  <= {clean_pipe[DELAY-2:0], window_clean};
    end
  end

  assign window_add     = active_pipe[DELAY-1];
  assign window_restart = first_pipe[DELAY-1];

  // OPEN AND CLEAN
  logic open;
  logic clean;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open             <= 1'b0;
      clean            <= 1'b0;
      window_done      <= 1'b0;
      window_all_clean <= 1'b0;
    end else begin
      window_done <= 1'b0;
      if (window_add) begin
        if (window_restart) begin
          open  <= 1'b1;
          clean <= clean_pipe[DELAY-1];
        end else begin
          clean <= clean && clean_pipe[DELAY-1];
        end
        if (last_pipe[DELAY-1]) begin
          open             <= 1'b0;
          window_done      <= open || window_restart;
          window_all_clean <= (clean || window_restart) && clean_pipe[DELAY-1];
        end
      end
    end
  end

endmodule
