// Power of the two T/2 sample parities and Stokes spread of the equalizer input, for the CMA start set.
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
    output logic                       start_shift,
    output logic [1:0]                 start_axis
);

  localparam int PART_W = SMP_W - START_DROP;
  localparam int PAIR_W = 2 * PART_W + 1;

  localparam int SUMS = 5;
  localparam int TERM_W = 2 * STOKES_W;
  localparam int TERM_GROUPS = START_PAIRS / 2;
  localparam int GROUP_W = TERM_W + 2;
  localparam int WORD_W = START_SUM_W - 2;

  typedef logic [START_SUM_W-1:0] sum_t;
  typedef logic signed [STOKES_W-1:0] stokes_t;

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

  // S1 = |x|^2 - |y|^2, S2 = 2 Re(x conj(y)), S3 = 2 Im(x conj(y)), without their low bits
  function automatic logic [2:0][STOKES_W-1:0] stokes(kd_smp_t x, kd_smp_t y);
    logic signed [PART_W-1:0] xr, xi, yr, yi;
    logic signed [2*PART_W+2:0] full[3];
    logic [2:0][STOKES_W-1:0] result;
    xr = PART_W'(x.re >>> START_DROP);
    xi = PART_W'(x.im >>> START_DROP);
    yr = PART_W'(y.re >>> START_DROP);
    yi = PART_W'(y.im >>> START_DROP);
    full[0] = (2*PART_W+3)'(xr * xr) + (2*PART_W+3)'(xi * xi) - (2*PART_W+3)'(yr * yr)
        - (2*PART_W+3)'(yi * yi);
    full[1] = ((2*PART_W+3)'(xr * yr) + (2*PART_W+3)'(xi * yi)) <<< 1;
    full[2] = ((2*PART_W+3)'(xi * yr) - (2*PART_W+3)'(xr * yi)) <<< 1;
    for (int axis = 0; axis < 3; axis++) begin
      result[axis] = STOKES_W'(full[axis] >>> STOKES_DROP);
    end
    return result;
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

  // STOKES COMPONENTS
  // Every measured sample of both parities, so the axis does not depend on the spike parity.
  logic [2*START_PAIRS-1:0][2:0][STOKES_W-1:0] stokes_q;

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2 * START_PAIRS; index++) begin
      stokes_q[index] <= stokes(sample_q[0][index], sample_q[1][index]);
    end
  end

  // WORD SUMS
  // Five sums: the even and odd pair powers, then the squares of S1, S2 and S3. The pair
  // powers fill the first half of the terms.
  function automatic logic [TERM_W-1:0] term(int sum, int index);
    stokes_t part;
    logic signed [2*STOKES_W-1:0] square;
    if (sum < 2) begin
      return index < START_PAIRS ? TERM_W'(pair_q[sum][index]) : '0;
    end
    part   = $signed(stokes_q[index][sum-2]);
    square = part * part;
    return TERM_W'($unsigned(square));
  endfunction

  logic [SUMS-1:0][TERM_GROUPS-1:0][GROUP_W-1:0] group_q;
  logic [SUMS-1:0][WORD_W-1:0] word_q;

  always_ff @(posedge clk) begin
    for (int sum = 0; sum < SUMS; sum++) begin
      logic [WORD_W-1:0] word;
      word = '0;
      for (int group = 0; group < TERM_GROUPS; group++) begin
        logic [GROUP_W-1:0] group_sum;
        group_sum = '0;
        for (int member = 0; member < 4; member++) begin
          group_sum += GROUP_W'(term(sum, 4 * group + member));
        end
        group_q[sum][group] <= group_sum;
        word += WORD_W'(group_q[sum][group]);
      end
      word_q[sum] <= word;
    end
  end

  // WINDOW SUMS AND VERDICT
  // A word that opens a window replaces the sums, so no clear is needed between windows. The
  // axis of least Stokes spread is the one nearest the transmitted polarizations, ties going to
  // the lower axis.
  sum_t [SUMS-1:0] sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q       <= '0;
      start_shift <= 1'b0;
      start_axis  <= 2'd0;
    end else begin
      for (int sum = 0; sum < SUMS; sum++) begin
        if (first_q[4]) begin
          sum_q[sum] <= take_q[4] ? START_SUM_W'(word_q[sum]) : '0;
        end else if (take_q[4]) begin
          sum_q[sum] <= saturate(sum_q[sum], word_q[sum]);
        end
      end
      start_shift <= sum_q[1] > sum_q[0];
      if (sum_q[4] < sum_q[2] && sum_q[4] < sum_q[3]) begin
        start_axis <= 2'd2;
      end else if (sum_q[3] < sum_q[2]) begin
        start_axis <= 2'd1;
      end else begin
        start_axis <= 2'd0;
      end
    end
  end

endmodule
