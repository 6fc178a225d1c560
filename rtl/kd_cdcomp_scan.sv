// Coefficient set decisions of kd_cdcomp and the blind CD scan.
module kd_cdcomp_scan
  import kd_pkg::*;
  import kd_cdcomp_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       scan_in_commit,         // marker on the unit input
    input  logic signed [    CD_W-1:0] scan_in_cd_value,
    input  logic                       scan_in_enable,         // MODE.CD_SCAN_ENABLE
    input  logic                       scan_in_start,
    input  logic                       scan_in_forced,
    input  logic        [METRIC_W-1:0] scan_in_metric,
    input  logic                       scan_in_metric_valid,
    output logic                       scan_coef_start,
    output logic signed [    CD_W-1:0] scan_coef_cd,
    output logic                       scan_coef_flip,
    output logic                       scan_coef_read_bank,
    output logic signed [    CD_W-1:0] scan_out_result,
    output logic                       scan_out_busy,
    output logic                       scan_out_done
);

  localparam int WINDOW = 256 / P;  // blocks per detector metric
  localparam int FLIP_DELAY = COEF_READ_STAGE;  // decision to the bank flip
  localparam int METRIC_DELAY = BINS_DEPTH - COEF_READ_STAGE + SCAN_METRIC_LATENCY;
  localparam int TAG_DELAY = FLIP_DELAY + METRIC_DELAY;  // decision side to metric side
  localparam int SLOT_W = $clog2(SCAN_DWELL);
  localparam int HYP_W = $clog2(SCAN_COARSE_COUNT);
  localparam int SUM_W = METRIC_W + $clog2(SCAN_DWELL / WINDOW) + 1;
  localparam int PASS_LAST = 2;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_DWELL,
    ST_WAIT,
    ST_FINAL
  } scan_state_e;

  typedef struct packed {
    logic measure;   // metric of a window inside one dwell
    logic last;      // last window of the dwell
    logic pass_end;  // last dwell of the pass
  } scan_tag_t;

  // ACTIVE COPIES
  logic signed [CD_W-1:0] cd_active_q;
  logic                   enable_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_active_q     <= '0;
      enable_active_q <= 1'b0;
    end else if (scan_in_commit) begin
      cd_active_q     <= scan_in_cd_value;
      enable_active_q <= scan_in_enable;
    end
  end

  // STATE
  scan_state_e            state_q;
  logic        [     1:0] pass_q;
  logic        [HYP_W-1:0] hyp_q;
  logic        [SLOT_W-1:0] slot_q;
  logic signed [CD_W-1:0] hyp_cd_q;
  logic signed [CD_W-1:0] step_q;
  logic        [HYP_W-1:0] count_q;
  logic signed [CD_W-1:0] result_q;
  logic signed [CD_W-1:0] set_cd_q;
  logic        [FLIP_DELAY:1] decided_q;
  logic                   pass_closed_q;
  logic signed [CD_W-1:0] best_cd_q;

  // DECISIONS
  // Every decision starts the generator and cancels a flip that an earlier one has not made yet,
  // so only the newest fill reaches the multiply and no fill writes a bank that is about to flip.
  logic                   decide;
  logic signed [CD_W-1:0] decide_cd;
  logic                   pending;
  logic                   use_scan;
  logic signed [CD_W-1:0] target_cd;
  logic signed [CD_W-1:0] next_step;
  logic signed [CD_W-1:0] next_first;

  assign pending   = |decided_q[FLIP_DELAY-1:1];
  assign use_scan  = enable_active_q | scan_in_forced;
  assign target_cd = use_scan ? result_q : cd_active_q;
  assign next_step = (pass_q == 2'd0) ? CD_W'(SCAN_MID_STEP) : CD_W'(SCAN_FINE_STEP);
  assign next_first = best_cd_q - CD_W'(SCAN_FINE_COUNT / 2) * next_step;

  always_comb begin
    decide    = 1'b0;
    decide_cd = set_cd_q;
    unique case (state_q)
      ST_IDLE: begin
        if (scan_in_start) begin
          decide    = 1'b1;
          decide_cd = -CD_W'(SCAN_COARSE_COUNT / 2) * CD_W'(SCAN_COARSE_STEP);
        end else if (scan_in_commit) begin
          decide    = 1'b1;
          decide_cd = (scan_in_enable | scan_in_forced) ? result_q : scan_in_cd_value;
        end else if (!pending && target_cd != set_cd_q) begin
          decide    = 1'b1;
          decide_cd = target_cd;
        end
      end
      ST_DWELL: begin
        if (slot_q == '0) begin
          decide    = 1'b1;
          decide_cd = hyp_cd_q + step_q;
        end
      end
      ST_WAIT: begin
        if (pass_closed_q) begin
          decide    = 1'b1;
          decide_cd = (pass_q == 2'(PASS_LAST)) ? (use_scan ? best_cd_q : cd_active_q) : next_first;
        end
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_cd_q  <= '0;
      decided_q <= '0;
    end else begin
      if (decide) begin
        set_cd_q  <= decide_cd;
        decided_q <= {{(FLIP_DELAY - 1) {1'b0}}, 1'b1};
      end else begin
        decided_q <= {decided_q[FLIP_DELAY-1:1], 1'b0};
      end
    end
  end

  assign scan_coef_start = decided_q[1];
  assign scan_coef_cd    = set_cd_q;
  assign scan_coef_flip  = decided_q[FLIP_DELAY];

  // BANK SELECT
  // The select toggles with the flip register and is kept here, where a decision in the clock
  // before the flip still cancels it, so the bin multiply reads its bank under a flop.
  logic read_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_q <= 1'b0;
    end else if (decided_q[FLIP_DELAY-1] && !decide) begin
      read_bank_q <= ~read_bank_q;
    end
  end

  assign scan_coef_read_bank = read_bank_q;

  // SCAN SEQUENCE
  // Passes of 33 hypotheses 128 ps/nm apart around zero, then 7 at 32 and 7 at 8 around the best
  // so far. Each hypothesis holds the multiply for one dwell of 16 blocks.
  logic last_slot;

  assign last_slot = (slot_q == SLOT_W'(SCAN_DWELL - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= ST_IDLE;
      pass_q   <= '0;
      hyp_q    <= '0;
      slot_q   <= '0;
      hyp_cd_q <= '0;
      step_q   <= '0;
      count_q  <= '0;
      result_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (scan_in_start) begin
            state_q  <= ST_DWELL;
            pass_q   <= '0;
            hyp_q    <= '0;
            slot_q   <= SLOT_W'(1);
            hyp_cd_q <= decide_cd;
            step_q   <= CD_W'(SCAN_COARSE_STEP);
            count_q  <= HYP_W'(SCAN_COARSE_COUNT - 1);
          end
        end
        ST_DWELL: begin
          slot_q <= slot_q + 1'b1;
          if (slot_q == '0) begin
            hyp_cd_q <= decide_cd;
          end
          if (last_slot) begin
            if (hyp_q == count_q) begin
              state_q <= ST_WAIT;
            end else begin
              hyp_q <= hyp_q + 1'b1;
            end
          end
        end
        ST_WAIT: begin
          if (pass_closed_q) begin
            if (pass_q == 2'(PASS_LAST)) begin
              state_q  <= ST_FINAL;
              result_q <= best_cd_q;
            end else begin
              state_q  <= ST_DWELL;
              pass_q   <= pass_q + 1'b1;
              hyp_q    <= '0;
              slot_q   <= SLOT_W'(1);
              hyp_cd_q <= decide_cd;
              step_q   <= next_step;
              count_q  <= HYP_W'(SCAN_FINE_COUNT - 1);
            end
          end
        end
        default: begin
          if (scan_coef_flip) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  assign scan_out_busy   = (state_q != ST_IDLE);
  assign scan_out_done   = (state_q == ST_FINAL) & scan_coef_flip;
  assign scan_out_result = result_q;

  // METRIC TAGS
  // A tag leaves with the hypothesis block and meets the metric of the window that ends on it.
  scan_tag_t                     tag_now;
  scan_tag_t [TAG_DELAY:1]       tag_q;

  always_comb begin
    tag_now          = '0;
    tag_now.measure  = (state_q == ST_DWELL) && ((32'(slot_q) % WINDOW) == WINDOW - 1);
    tag_now.last     = (state_q == ST_DWELL) && last_slot;
    tag_now.pass_end = (state_q == ST_DWELL) && last_slot && (hyp_q == count_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[TAG_DELAY-1:1], tag_now};
    end
  end

  // SCORES
  // The sum closes one clock after the last window of a dwell, so the compare sees a whole sum.
  logic        [SUM_W-1:0] sum_q;
  logic        [SUM_W-1:0] best_sum_q;
  logic                    close_q;
  logic                    close_end_q;
  logic                    first_q;
  logic signed [ CD_W-1:0] measured_cd_q;
  scan_tag_t               tag_metric;

  assign tag_metric = tag_q[TAG_DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q         <= '0;
      best_sum_q    <= '0;
      best_cd_q     <= '0;
      close_q       <= 1'b0;
      close_end_q   <= 1'b0;
      first_q       <= 1'b0;
      measured_cd_q <= '0;
      pass_closed_q <= 1'b0;
    end else begin
      close_q       <= tag_metric.last;
      close_end_q   <= tag_metric.pass_end;
      pass_closed_q <= close_q & close_end_q;

      if (close_q) begin
        sum_q <= '0;
      end else if (tag_metric.measure && scan_in_metric_valid) begin
        sum_q <= sum_q + SUM_W'(scan_in_metric);
      end

      // A new pass starts after the previous one has closed, so its first hypothesis
      // replaces whatever best the last pass left.
      if ((state_q == ST_IDLE && scan_in_start) || (state_q == ST_WAIT && pass_closed_q)) begin
        first_q       <= 1'b1;
        measured_cd_q <= decide_cd;
      end else if (close_q) begin
        first_q       <= 1'b0;
        measured_cd_q <= measured_cd_q + step_q;
        if (first_q || sum_q > best_sum_q) begin
          best_sum_q <= sum_q;
          best_cd_q  <= measured_cd_q;
        end
      end
    end
  end

endmodule
