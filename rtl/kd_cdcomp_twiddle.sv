// Constant twiddle multiply, products in the first register and the rounded sum in the second.
module kd_cdcomp_twiddle
  import kd_cdcomp_pkg::*;
  import kd_cdcomp_table_pkg::*;
#(
    parameter int INDEX   = 0,    // angle in 1/256 of a turn
    parameter bit INVERSE = 1'b0
) (
    input  logic            clk,
    input  kd_cdcomp_data_t twiddle_data_in,
    output kd_cdcomp_data_t twiddle_data_out
);

  localparam int QUARTER = 64;

  if (INDEX % QUARTER == 0) begin : g_rotate

    // Multiples of a quarter turn are exact, so they are a swap and a sign change in the same
    // two registers.
    localparam int TURNS = INVERSE ? (4 - INDEX / QUARTER) % 4 : INDEX / QUARTER;

    kd_cdcomp_data_t rotated;
    kd_cdcomp_data_t rotated_s1;

    always_comb begin
      case (TURNS)
        1: begin
          rotated.re = twiddle_data_in.im;
          rotated.im = -twiddle_data_in.re;
        end
        2: begin
          rotated.re = -twiddle_data_in.re;
          rotated.im = -twiddle_data_in.im;
        end
        3: begin
          rotated.re = -twiddle_data_in.im;
          rotated.im = twiddle_data_in.re;
        end
        default: rotated = twiddle_data_in;
      endcase
    end

    always_ff @(posedge clk) begin
      rotated_s1       <= rotated;
      twiddle_data_out <= rotated_s1;
    end

  end else begin : g_multiply

    // Forward W = cos - j sin, inverse W = cos + j sin
    localparam logic signed [TWIDDLE_W-1:0] COSINE = TWIDDLE_W'(twiddle_cos(8'(INDEX)));
    localparam logic signed [TWIDDLE_W-1:0] SINE = INVERSE ? TWIDDLE_W'(twiddle_sin(
        8'(INDEX)
    )) : TWIDDLE_W'(-twiddle_sin(
        8'(INDEX)
    ));
    localparam int PRODUCT_W = DATA_W + TWIDDLE_W;
    localparam int SUM_W = PRODUCT_W + 1;
    localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (TWIDDLE_FRAC - 1);

    logic signed [PRODUCT_W-1:0] re_cos_s1;
    logic signed [PRODUCT_W-1:0] im_sin_s1;
    logic signed [PRODUCT_W-1:0] re_sin_s1;
    logic signed [PRODUCT_W-1:0] im_cos_s1;
    // verilator lint_off UNUSEDSIGNAL
    // The rounded-off fraction and the sign copies above DATA_W are dropped.
    logic signed [    SUM_W-1:0] sum_re;
    logic signed [    SUM_W-1:0] sum_im;
    // verilator lint_on UNUSEDSIGNAL

    // PRODUCTS
    always_ff @(posedge clk) begin
      re_cos_s1 <= PRODUCT_W'(twiddle_data_in.re) * PRODUCT_W'(COSINE);
      im_sin_s1 <= PRODUCT_W'(twiddle_data_in.im) * PRODUCT_W'(SINE);
      re_sin_s1 <= PRODUCT_W'(twiddle_data_in.re) * PRODUCT_W'(SINE);
      im_cos_s1 <= PRODUCT_W'(twiddle_data_in.im) * PRODUCT_W'(COSINE);
    end

    // ROUNDED SUM
    always_comb begin
      sum_re = SUM_W'(re_cos_s1) - SUM_W'(im_sin_s1) + HALF;
      sum_im = SUM_W'(re_sin_s1) + SUM_W'(im_cos_s1) + HALF;
    end

    always_ff @(posedge clk) begin
      twiddle_data_out.re <= sum_re[TWIDDLE_FRAC+DATA_W-1:TWIDDLE_FRAC];
      twiddle_data_out.im <= sum_im[TWIDDLE_FRAC+DATA_W-1:TWIDDLE_FRAC];
    end

  end

endmodule
