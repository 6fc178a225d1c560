// Power of the two T/2 sample parities at the equalizer input, for the CMA start spike.
module kd_adapt_start
  import kd_pkg::*;
  import kd_adapt_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Only the first START_PAIRS pairs of every word are measured.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kd_smp_t [NPOL-1:0][T2-1:0] timing_adapt_data,
    input  kd_sb_t                     timing_adapt_sb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       start_pick,
    output logic                       start_shift
);

  localparam int PART_W = SMP_W - START_DROP;
  localparam int PAIR_W = 2 * PART_W + 1;
  localparam int GROUP_W = PAIR_W + 2;
  localparam int WORD_W = GROUP_W + 2;
  localparam int GROUPS = START_PAIRS / 4;

  typedef logic [START_SUM_W-1:0] sum_t;

  function automatic logic [PAIR_W-1:0] power(kd_smp_t x, kd_smp_t y);
    logic signed [PART_W-1:0] part[4];
    logic [PAIR_W-1:0] total;
    part[0] = PART_W'(x.re >>> START_DROP);
    part[1] = PART_W'(x.im >>> START_DROP);
    part[2] = PART_W'(y.re >>> START_DROP);
    part[3] = PART_W'(y.im >>> START_DROP);
    total   = '0;
    for (int index = 0; index < 4; index++) begin
      total += PAIR_W'(part[index] * part[index]);
    end
    return total;
  endfunction

  function automatic sum_t saturate(sum_t sum, logic [WORD_W-1:0] value);
    logic [START_SUM_W:0] wide;
    wide = {1'b0, sum} + (START_SUM_W + 1)'(value);
    return wide[START_SUM_W] ? '1 : wide[START_SUM_W-1:0];
  endfunction

  // WINDOW MARKS
  // Each stage carries whether its word is measured and whether it opens a window.
  logic pick_last_q;
  logic first;
  logic take;
  logic [4:1] take_q;
  logic [4:1] first_q;

  assign first = start_pick && !pick_last_q;
  assign take  = start_pick && timing_adapt_sb.valid && timing_adapt_sb.clean;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_last_q <= 1'b0;
      take_q      <= '0;
      first_q     <= '0;
    end else begin
      pick_last_q <= start_pick;
      take_q      <= {take_q[3:1], take};
      first_q     <= {first_q[3:1], first};
    end
  end

  // MEASURED SAMPLES
  // Registered before the squares, so no multiply starts at a module input.
  kd_smp_t [NPOL-1:0][2*START_PAIRS-1:0] sample_q;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      sample_q[pol] <= timing_adapt_data[pol][2*START_PAIRS-1:0];
    end
  end

  // PAIR POWERS
  // Sample 2k is on the parity of the centre tap of every output, sample 2k + 1 on the other.
  logic [1:0][START_PAIRS-1:0][PAIR_W-1:0] pair_q;

  always_ff @(posedge clk) begin
    for (int pair = 0; pair < START_PAIRS; pair++) begin
      pair_q[0][pair] <= power(sample_q[0][2*pair], sample_q[1][2*pair]);
      pair_q[1][pair] <= power(sample_q[0][2*pair+1], sample_q[1][2*pair+1]);
    end
  end

  // WORD SUMS
  logic [1:0][GROUPS-1:0][GROUP_W-1:0] group_q;
  logic [1:0][WORD_W-1:0] word_q;

  always_ff @(posedge clk) begin
    for (int parity = 0; parity < 2; parity++) begin
      logic [WORD_W-1:0] word;
      word = '0;
      for (int group = 0; group < GROUPS; group++) begin
        logic [GROUP_W-1:0] group_sum;
        group_sum = '0;
        for (int member = 0; member < 4; member++) begin
          group_sum += GROUP_W'(pair_q[parity][4*group+member]);
        end
        group_q[parity][group] <= group_sum;
        word += WORD_W'(group_q[parity][group]);
      end
      word_q[parity] <= word;
    end
  end

  // WINDOW SUMS AND VERDICT
  // A word that opens a window replaces the sums, so no clear is needed between windows.
  sum_t [1:0] sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q       <= '0;
      start_shift <= 1'b0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        if (first_q[4]) begin
          sum_q[parity] <= take_q[4] ? START_SUM_W'(word_q[parity]) : '0;
        end else if (take_q[4]) begin
          sum_q[parity] <= saturate(sum_q[parity], word_q[parity]);
        end
      end
      start_shift <= sum_q[1] > sum_q[0];
    end
  end

endmodule
