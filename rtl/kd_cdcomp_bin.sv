// Multiply of one bin of both polarizations by its coefficient, with the rounded results.
module kd_cdcomp_bin
  import kd_pkg::*;
  import kd_cdcomp_pkg::*;
(
    input  logic                       clk,
    input  kd_cdcomp_coef_t            bank_bin_coef0,
    input  kd_cdcomp_coef_t            bank_bin_coef1,
    input  logic                       scan_bin_read_bank,
    input  kd_cdcomp_data_t [NPOL-1:0] fft_bin_data,
    output kd_cdcomp_data_t [NPOL-1:0] bin_ifft_data,       // to the inverse transform
    output kd_bin_t         [NPOL-1:0] bin_timing_data,     // exported, half input LSBs
    output logic                       bin_timing_clip      // an exported bin saturated
);

  localparam int PRESUM_W = DATA_W + 1;
  localparam int COEF_SUM_W = COEF_W + 1;
  localparam int PRODUCT_W = DATA_W + COEF_W + 1;
  localparam int RESULT_W = PRODUCT_W + 1;
  localparam int BINS_SHIFT = COEF_FRAC + FRAC_W - 1;  // exported bins count half input LSBs
  localparam int ROUNDED_W = RESULT_W - BINS_SHIFT;
  localparam logic signed [RESULT_W-1:0] HALF_INTERNAL = RESULT_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [RESULT_W-1:0] HALF_EXPORT = RESULT_W'(1) <<< (BINS_SHIFT - 1);
  localparam logic signed [ROUNDED_W-1:0] BIN_MAX = ROUNDED_W'((1 << (BIN_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] BIN_MIN = -ROUNDED_W'(1 << (BIN_W - 1));

  // Elements of packed arrays are only signed through a signed named type.
  typedef logic signed [DATA_W-1:0] data_word_t;
  typedef logic signed [PRESUM_W-1:0] presum_word_t;
  typedef logic signed [COEF_W-1:0] coef_word_t;
  typedef logic signed [COEF_SUM_W-1:0] coef_sum_word_t;
  typedef logic signed [PRODUCT_W-1:0] product_word_t;
  typedef logic signed [RESULT_W-1:0] result_word_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_word_t;

  // BANK SELECT
  kd_cdcomp_coef_t bank_coef;

  assign bank_coef = scan_bin_read_bank ? bank_bin_coef1 : bank_bin_coef0;

  // PRE-ADDS
  // Three multiplies: re = c(a+b) - b(c+d), im = c(a+b) + a(d-c).
  coef_word_t                coef_re_s1;
  coef_sum_word_t            coef_diff_s1;
  coef_sum_word_t            coef_sum_s1;
  data_word_t     [NPOL-1:0] data_re_s1;
  data_word_t     [NPOL-1:0] data_im_s1;
  presum_word_t   [NPOL-1:0] presum_s1;

  always_ff @(posedge clk) begin
    coef_re_s1   <= bank_coef.re;
    coef_diff_s1 <= COEF_SUM_W'(bank_coef.im) - COEF_SUM_W'(bank_coef.re);
    coef_sum_s1  <= COEF_SUM_W'(bank_coef.im) + COEF_SUM_W'(bank_coef.re);
    for (int pol = 0; pol < NPOL; pol++) begin
      data_re_s1[pol] <= fft_bin_data[pol].re;
      data_im_s1[pol] <= fft_bin_data[pol].im;
      presum_s1[pol]  <= PRESUM_W'(fft_bin_data[pol].re) + PRESUM_W'(fft_bin_data[pol].im);
    end
  end

  // PRODUCTS
  product_word_t [NPOL-1:0] common_s2;
  product_word_t [NPOL-1:0] re_s2;
  product_word_t [NPOL-1:0] im_s2;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NPOL; pol++) begin
      common_s2[pol] <= PRODUCT_W'(coef_re_s1) * PRODUCT_W'(presum_s1[pol]);
      re_s2[pol]     <= PRODUCT_W'(coef_sum_s1) * PRODUCT_W'(data_im_s1[pol]);
      im_s2[pol]     <= PRODUCT_W'(coef_diff_s1) * PRODUCT_W'(data_re_s1[pol]);
    end
  end

  // ROUNDED SUMS
  // The rounding constant is added in the same sum as the two products, so each result is one
  // three-operand add. The internal bins drop their top bits without a check because the range
  // bound of the unit note keeps them inside DATA_W.
  function automatic logic bin_outside(input rounded_word_t value);
    return (value > BIN_MAX) || (value < BIN_MIN);
  endfunction

  function automatic logic signed [BIN_W-1:0] clip_bin(input rounded_word_t value);
    if (value > BIN_MAX) begin
      return BIN_MAX[BIN_W-1:0];
    end else if (value < BIN_MIN) begin
      return BIN_MIN[BIN_W-1:0];
    end
    return value[BIN_W-1:0];
  endfunction

  result_word_t  [NPOL-1:0] internal_re;
  result_word_t  [NPOL-1:0] internal_im;
  result_word_t  [NPOL-1:0] export_re;
  result_word_t  [NPOL-1:0] export_im;
  rounded_word_t [NPOL-1:0] rounded_re;
  rounded_word_t [NPOL-1:0] rounded_im;
  logic          [NPOL-1:0] clip;

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      internal_re[pol] = RESULT_W'(common_s2[pol]) - RESULT_W'(re_s2[pol]) + HALF_INTERNAL;
      internal_im[pol] = RESULT_W'(common_s2[pol]) + RESULT_W'(im_s2[pol]) + HALF_INTERNAL;
      export_re[pol]   = RESULT_W'(common_s2[pol]) - RESULT_W'(re_s2[pol]) + HALF_EXPORT;
      export_im[pol]   = RESULT_W'(common_s2[pol]) + RESULT_W'(im_s2[pol]) + HALF_EXPORT;
      rounded_re[pol]  = ROUNDED_W'(export_re[pol] >>> BINS_SHIFT);
      rounded_im[pol]  = ROUNDED_W'(export_im[pol] >>> BINS_SHIFT);
      clip[pol]        = bin_outside(rounded_re[pol]) || bin_outside(rounded_im[pol]);
    end
  end

  always_ff @(posedge clk) begin
    bin_timing_clip <= |clip;
    for (int pol = 0; pol < NPOL; pol++) begin
      bin_ifft_data[pol].re   <= DATA_W'(internal_re[pol] >>> COEF_FRAC);
      bin_ifft_data[pol].im   <= DATA_W'(internal_im[pol] >>> COEF_FRAC);
      bin_timing_data[pol].re <= clip_bin(rounded_re[pol]);
      bin_timing_data[pol].im <= clip_bin(rounded_im[pol]);
    end
  end

endmodule
