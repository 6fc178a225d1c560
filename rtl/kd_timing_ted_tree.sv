// Sum of one cross product over every bin pair of a block, registered every two adder levels.
module kd_timing_ted_tree
  import kd_timing_ted_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  kd_ted_mul_t  [TED_NPAIR-1:0] tree_in_mul_b2,
    input  logic                         tree_in_clean_b5,  // block was valid and clean
    output kd_ted_corr_t                 tree_out_corr_b6
);

  localparam int TREE = 64;  // pairs the four-stage tree can take

  typedef struct packed {
    logic signed [TED_CORR_W-1:0] k1;
    logic signed [TED_CORR_W-1:0] k2;
    logic signed [TED_CORR_W-1:0] k3;
  } sum_t;

  // B3 FIRST LEVEL
  // k1, k2 and k3 are summed on their own and the post-add of the three-multiply product is left
  // to the root, so the stage behind the slice boundary holds a single adder level. Every sum
  // wraps at TED_CORR_W bits, so the result equals post-adding each pair first.
  sum_t [TREE/2-1:0] tree_sum_b3;

  always_ff @(posedge clk) begin
    for (int group = 0; group < TREE / 2; group++) begin
      tree_sum_b3[group] <= '0;
      if (2 * group < TED_NPAIR) begin
        tree_sum_b3[group].k1 <= TED_CORR_W'(tree_in_mul_b2[2*group].k1);
        tree_sum_b3[group].k2 <= TED_CORR_W'(tree_in_mul_b2[2*group].k2);
        tree_sum_b3[group].k3 <= TED_CORR_W'(tree_in_mul_b2[2*group].k3);
      end
      if (2 * group + 1 < TED_NPAIR) begin
        tree_sum_b3[group].k1 <= TED_CORR_W'(tree_in_mul_b2[2*group].k1)
            + TED_CORR_W'(tree_in_mul_b2[2*group+1].k1);
        tree_sum_b3[group].k2 <= TED_CORR_W'(tree_in_mul_b2[2*group].k2)
            + TED_CORR_W'(tree_in_mul_b2[2*group+1].k2);
        tree_sum_b3[group].k3 <= TED_CORR_W'(tree_in_mul_b2[2*group].k3)
            + TED_CORR_W'(tree_in_mul_b2[2*group+1].k3);
      end
    end
  end

  // B4 B5 TWO LEVELS PER STAGE
  sum_t [ TREE/8-1:0] tree_sum_b4;
  sum_t [TREE/32-1:0] tree_sum_b5;

  always_ff @(posedge clk) begin
    for (int group = 0; group < TREE / 8; group++) begin
      tree_sum_b4[group] <= add4(tree_sum_b3[4*group+:4]);
    end
    for (int group = 0; group < TREE / 32; group++) begin
      tree_sum_b5[group] <= add4(tree_sum_b4[4*group+:4]);
    end
  end

  // B6 LAST LEVEL AND POST-ADD
  // A block that is not clean enters the window as zero.
  sum_t tree_total;

  always_comb begin
    tree_total.k1 = tree_sum_b5[0].k1 + tree_sum_b5[1].k1;
    tree_total.k2 = tree_sum_b5[0].k2 + tree_sum_b5[1].k2;
    tree_total.k3 = tree_sum_b5[0].k3 + tree_sum_b5[1].k3;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_out_corr_b6 <= '0;
    end else begin
      tree_out_corr_b6.re <= tree_in_clean_b5 ? tree_total.k1 - tree_total.k3 : '0;
      tree_out_corr_b6.im <= tree_in_clean_b5 ? tree_total.k1 + tree_total.k2 : '0;
    end
  end

  // HELPERS
  function automatic sum_t add4(input sum_t [3:0] value);
    sum_t result;
    result.k1 = (value[0].k1 + value[1].k1) + (value[2].k1 + value[3].k1);
    result.k2 = (value[0].k2 + value[1].k2) + (value[2].k2 + value[3].k2);
    result.k3 = (value[0].k3 + value[1].k3) + (value[2].k3 + value[3].k3);
    return result;
  endfunction

endmodule
