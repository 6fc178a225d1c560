// Fully parallel mixed-radix FFT, decimation in frequency, natural order in and out.
module kd_cdcomp_fft
  import kd_pkg::*;
  import kd_cdcomp_pkg::*;
#(
    parameter bit INVERSE = 1'b0
) (
    input  logic                    clk,
    input  kd_cdcomp_data_t [N-1:0] fft_data_in,
    output kd_cdcomp_data_t [N-1:0] fft_data_out
);

  kd_cdcomp_data_t [NSTAGE:0][N-1:0] stage_data;  // input of each stage, the last one is the result
  kd_cdcomp_data_t [NSTAGE-1:0][N-1:0] butterfly_data;

  assign stage_data[0] = fft_data_in;

  // STAGES
  for (genvar stage = 0; stage < NSTAGE; stage++) begin : g_stage
    localparam int RADIX = stage_radix(stage);
    localparam int SIZE = stage_size(stage);
    localparam int STRIDE = SIZE / RADIX;

    // Butterflies
    for (genvar group = 0; group < N / SIZE; group++) begin : g_group
      for (genvar offset = 0; offset < STRIDE; offset++) begin : g_offset
        localparam int BASE = group * SIZE + offset;

        if (RADIX == 4) begin : g_radix4
          kd_cdcomp_data_t [3:0] result;

          kd_cdcomp_bfly4 #(
              .INVERSE(INVERSE)
          ) u_bfly (
              .clk(clk),
              .bfly_data_in({
                stage_data[stage][BASE+3*STRIDE],
                stage_data[stage][BASE+2*STRIDE],
                stage_data[stage][BASE+STRIDE],
                stage_data[stage][BASE]
              }),
              .bfly_data_out(result)
          );

          for (genvar leg = 0; leg < 4; leg++) begin : g_leg
            assign butterfly_data[stage][BASE+leg*STRIDE] = result[leg];
          end
        end else begin : g_radix2
          kd_cdcomp_data_t [1:0] result;

          kd_cdcomp_bfly2 #(
              .INVERSE(INVERSE)
          ) u_bfly (
              .clk          (clk),
              .bfly_data_in ({stage_data[stage][BASE+STRIDE], stage_data[stage][BASE]}),
              .bfly_data_out(result)
          );

          for (genvar leg = 0; leg < 2; leg++) begin : g_leg
            assign butterfly_data[stage][BASE+leg*STRIDE] = result[leg];
          end
        end
      end
    end

    // Twiddles W_SIZE^(offset*leg) between stages
    // The products take the magnitudes of the first-octant angle and the sum gives them the order
    // and signs of the twiddle, so synthesis maps a few dozen bodies and not one per angle.
    if (stage < NSTAGE - 1) begin : g_twiddle
      for (genvar point = 0; point < N; point++) begin : g_point
        localparam int OFFSET = (point % SIZE) % STRIDE;
        localparam int LEG = (point % SIZE) / STRIDE;
        localparam int INDEX = (OFFSET * LEG * (TWIDDLE_POINTS / SIZE)) % TWIDDLE_POINTS;

        if (INDEX % TWIDDLE_QUARTER == 0) begin : g_rotate
          kd_cdcomp_twiddle_rotate #(
              .TURNS(twiddle_turns(INDEX, INVERSE))
          ) u_rotate (
              .clk            (clk),
              .rotate_data_in (butterfly_data[stage][point]),
              .rotate_data_out(stage_data[stage+1][point])
          );
        end else begin : g_multiply
          kd_cdcomp_product_t product_sum_data;

          if (!twiddle_matches(INDEX, INVERSE)) begin : g_table_check
            $error("kd_cdcomp twiddle %0d is not a signed copy of its first-octant angle", INDEX);
          end

          kd_cdcomp_twiddle_product #(
              .ANGLE(twiddle_angle(INDEX))
          ) u_product (
              .clk             (clk),
              .product_data_in (butterfly_data[stage][point]),
              .product_data_out(product_sum_data)
          );

          kd_cdcomp_twiddle_sum #(
              .SWAP           (twiddle_swap(INDEX)),
              .COSINE_NEGATIVE(twiddle_cosine(INDEX) < 0),
              .SINE_NEGATIVE  (twiddle_sine(INDEX, INVERSE) < 0)
          ) u_sum (
              .clk         (clk),
              .sum_data_in (product_sum_data),
              .sum_data_out(stage_data[stage+1][point])
          );
        end
      end
    end else begin : g_last
      assign stage_data[stage+1] = butterfly_data[stage];
    end
  end

  // DIGIT REVERSAL
  for (genvar bin = 0; bin < N; bin++) begin : g_bin
    assign fft_data_out[bin] = stage_data[NSTAGE][bin_position(bin)];
  end

endmodule
